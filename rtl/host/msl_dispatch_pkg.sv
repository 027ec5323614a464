// Job records and constants shared by the dispatcher units
package msl_dispatch_pkg;
  import msl_pkg::*;

  // Context indices, engine numbers and AXI IDs are sized for the largest
  // build, so a smaller one keeps the same ID map
  localparam int unsigned MAX_CONTEXTS = MAX_ENGINES * NUM_CTX;
  localparam int unsigned CTX_INDEX_BITS = $clog2(MAX_CONTEXTS);
  localparam int unsigned ENGINE_BITS = $clog2(MAX_ENGINES);
  localparam int unsigned GEN_BITS = 16;

  typedef logic [CTX_INDEX_BITS-1:0] ctx_index_t;
  typedef logic [ENGINE_BITS-1:0] engine_t;
  typedef logic [GEN_BITS-1:0] gen_t;

  // KEY_LOAD staging reads use the first ID above the context IDs
  localparam axi_id_t KEY_LOAD_ID = axi_id_t'(1 + MAX_CONTEXTS);

  // PAIRS THE DISPATCHER RUNS
  // A pair is supported when the microcode ROM holds its program
  typedef logic [6:0] pair_index_t;

  function automatic pair_index_t pair_index(input logic [3:0] op, input logic [2:0] size);
    return {op, size};
  endfunction

  function automatic logic [127:0] supported_pairs();
    logic [127:0] pairs;
    pairs = '0;
    for (int p = 0; p < msl_ucode_pkg::NUM_PROGRAMS; p++) begin
      pairs[pair_index(msl_ucode_pkg::UCODE_PROGRAMS[p].op[3:0],
                       msl_ucode_pkg::UCODE_PROGRAMS[p].size[2:0])] = 1'b1;
    end
    return pairs;
  endfunction

  localparam logic [127:0] SUPPORTED_PAIRS = supported_pairs();

  // RSA CONTEXT MAP (64-bit word addresses)
  localparam ctx_addr_t RSA_M_BASE = 10'd0;  // m, then the result
  localparam ctx_addr_t RSA_N_BASE = 10'd72;
  localparam ctx_addr_t RSA_E_BASE = 10'd144;
  localparam ctx_addr_t RSA_ENT_BASE = 10'd146;
  localparam ctx_addr_t RSA_P_BASE = 10'd152;
  localparam ctx_addr_t RSA_Q_BASE = 10'd192;
  localparam ctx_addr_t RSA_QINV_BASE = 10'd232;
  localparam ctx_addr_t RSA_R2N_BASE = 10'd272;
  localparam ctx_addr_t RSA_DP_BASE = 10'd864;
  localparam ctx_addr_t RSA_DQ_BASE = 10'd904;
  localparam ctx_addr_t RSA_R2P_BASE = 10'd944;
  localparam ctx_addr_t RSA_R2Q_BASE = 10'd984;

  function automatic logic is_rsa(input size_e size);
    return size inside {SZ_RSA2048, SZ_RSA3072, SZ_RSA4096};
  endfunction

  // INPUT FIELDS
  localparam int unsigned MAX_FIELDS = 7;
  typedef logic [2:0] field_index_t;
  typedef logic [12:0] in_offset_t;

  typedef enum logic [2:0] {
    RANGE_NONE,
    RANGE_ORDER,  // 0 < v < n
    RANGE_PRIME,  // v < p
    RANGE_MODULUS,  // v < N, N from the bound store
    RANGE_EXPONENT,  // odd and greater than one
    RANGE_ODD_TOP  // odd, top word at the job's size not zero
  } range_e;

  // Little-endian fields are read as big-endian 64-bit words and byte-swapped,
  // so the DMA and the window of the root-of-trust build see only big-endian requests.
  typedef enum logic [1:0] {
    FORM_BIG,
    FORM_LITTLE,
    FORM_U,       // little-endian, bit 255 cleared
    FORM_SCALAR   // little-endian, clamped
  } form_e;

  typedef struct packed {
    field_bytes_t bytes;
    in_offset_t   offset;      // from IN_ADDR
    ctx_addr_t    base;        // least significant word
    form_e        form;
    range_e       range;
    logic         keep_bound;  // also kept as the bound of a later field
  } field_t;

  function automatic field_t make_field(input field_bytes_t bytes, input in_offset_t offset,
                                        input ctx_addr_t base, input form_e form,
                                        input range_e range, input logic keep_bound);
    field_t field;
    field.bytes = bytes;
    field.offset = offset;
    field.base = base;
    field.form = form;
    field.range = range;
    field.keep_bound = keep_bound;
    return field;
  endfunction

  function automatic ctx_addr_t ec_in(input int unsigned k);
    return EC_IN_BASE + ctx_addr_t'(EC_FIELD_STRIDE * k);
  endfunction

  function automatic field_index_t field_count(input opcode_e op, input size_e size,
                                               input logic key_in_slot);
    case (op)
      OP_ECDSA_SIGN:   return key_in_slot ? 3'd1 : 3'd2;
      OP_ECDSA_VERIFY: return 3'd5;
      OP_EC_KEYGEN:    return key_in_slot ? 3'd0 : 3'd1;
      OP_ECDH:         return key_in_slot ? 3'd2 : 3'd3;
      OP_X25519:       return key_in_slot ? 3'd1 : 3'd2;
      OP_RSA_CRT_SIGN: return 3'd1;
      OP_RSA_PUBLIC:   return 3'd3;
      OP_KEY_LOAD:     return is_rsa(size) ? 3'd7 : 3'd1;
      default:         return 3'd0;
    endcase
  endfunction

  // Field k of the input buffer, in buffer order
  function automatic field_t field_plan(input opcode_e op, input size_e size,
                                        input logic key_in_slot, input field_index_t index);
    field_t       list      [MAX_FIELDS];
    field_bytes_t length;
    field_bytes_t half;
    in_offset_t   step;
    in_offset_t   half_step;
    length    = field_bytes(size);
    half      = length >> 1;
    step      = in_offset_t'(length);
    half_step = in_offset_t'(half);
    for (int k = 0; k < MAX_FIELDS; k++) list[k] = '0;

    case (op)
      OP_ECDSA_SIGN: begin
        list[0] = make_field(length, '0, ec_in(0), FORM_BIG, RANGE_NONE, 1'b0);
        list[1] = make_field(length, step, EC_KEY_BASE, FORM_BIG, RANGE_ORDER, 1'b0);
      end
      OP_ECDSA_VERIFY: begin
        list[0] = make_field(length, '0, ec_in(0), FORM_BIG, RANGE_NONE, 1'b0);
        list[1] = make_field(length, step, ec_in(1), FORM_BIG, RANGE_ORDER, 1'b0);
        list[2] = make_field(length, in_offset_t'(2 * step), ec_in(2), FORM_BIG, RANGE_ORDER, 1'b0);
        list[3] = make_field(length, in_offset_t'(3 * step), ec_in(3), FORM_BIG, RANGE_PRIME, 1'b0);
        list[4] = make_field(length, in_offset_t'(4 * step), ec_in(4), FORM_BIG, RANGE_PRIME, 1'b0);
      end
      OP_EC_KEYGEN: list[0] = make_field(length, '0, EC_KEY_BASE, FORM_BIG, RANGE_ORDER, 1'b0);
      OP_ECDH: begin
        list[0] = make_field(length, '0, ec_in(0), FORM_BIG, RANGE_PRIME, 1'b0);
        list[1] = make_field(length, step, ec_in(1), FORM_BIG, RANGE_PRIME, 1'b0);
        list[2] =
            make_field(length, in_offset_t'(2 * step), EC_KEY_BASE, FORM_BIG, RANGE_ORDER, 1'b0);
      end
      OP_X25519: begin
        list[0] = make_field(length, '0, ec_in(0), FORM_U, RANGE_NONE, 1'b0);
        list[1] = make_field(length, step, EC_KEY_BASE, FORM_SCALAR, RANGE_NONE, 1'b0);
      end
      OP_RSA_CRT_SIGN: list[0] = make_field(length, '0, RSA_M_BASE, FORM_BIG, RANGE_MODULUS, 1'b0);
      OP_RSA_PUBLIC: begin
        list[0] = make_field(length, '0, RSA_N_BASE, FORM_BIG, RANGE_ODD_TOP, 1'b1);
        list[1] = make_field(field_bytes_t'(4), step, RSA_E_BASE, FORM_BIG, RANGE_EXPONENT, 1'b0);
        list[2] =
            make_field(length, step + in_offset_t'(4), RSA_M_BASE, FORM_BIG, RANGE_MODULUS, 1'b0);
      end
      OP_KEY_LOAD: begin
        if (is_rsa(size)) begin
          // N, e, p, q, d_p, d_q, q_inv, checked by the load program
          list[0] = make_field(length, '0, RSA_N_BASE, FORM_BIG, RANGE_NONE, 1'b0);
          list[1] = make_field(field_bytes_t'(4), step, RSA_E_BASE, FORM_BIG, RANGE_NONE, 1'b0);
          list[2] =
              make_field(half, step + in_offset_t'(4), RSA_P_BASE, FORM_BIG, RANGE_NONE, 1'b0);
          list[3] = make_field(half, step + in_offset_t'(4) + half_step, RSA_Q_BASE, FORM_BIG,
                               RANGE_NONE, 1'b0);
          list[4] = make_field(half, step + in_offset_t'(4) + 2 * half_step, RSA_DP_BASE, FORM_BIG,
                               RANGE_NONE, 1'b0);
          list[5] = make_field(half, step + in_offset_t'(4) + 3 * half_step, RSA_DQ_BASE, FORM_BIG,
                               RANGE_NONE, 1'b0);
          list[6] = make_field(
              half,
              step + in_offset_t'(4) + 4 * half_step,
              RSA_QINV_BASE,
              FORM_BIG,
              RANGE_NONE,
              1'b0
          );
        end else if (size == SZ_X25519) begin
          list[0] = make_field(length, '0, '0, FORM_LITTLE, RANGE_NONE, 1'b0);
        end else begin
          list[0] = make_field(length, '0, '0, FORM_BIG, RANGE_ORDER, 1'b0);
        end
      end
      default: ;
    endcase

    // A private key from a slot is the last field and is not read
    if (index >= field_count(op, size, key_in_slot)) return '0;
    return list[index];
  endfunction

  function automatic words_t words_of(input field_bytes_t bytes);
    return words_t'((11'(bytes) + 11'd7) >> 3);
  endfunction

  // RESULTS
  function automatic logic [1:0] result_count(input opcode_e op);
    case (op)
      OP_ECDSA_SIGN, OP_EC_KEYGEN: return 2'd2;
      OP_ECDH, OP_X25519, OP_RSA_CRT_SIGN, OP_RSA_PUBLIC: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  function automatic ctx_addr_t result_base(input opcode_e op);
    return (op inside {OP_RSA_CRT_SIGN, OP_RSA_PUBLIC}) ? RSA_M_BASE : EC_OUT_BASE;
  endfunction

  function automatic ctx_addr_t entropy_base(input opcode_e op);
    return (op == OP_RSA_CRT_SIGN) ? RSA_ENT_BASE : EC_ENT_BASE;
  endfunction

  // RANGE BOUNDS
  // Word w of n or p of a NIST curve, from the curve constant table
  function automatic logic [63:0] curve_bound_word(input size_e size, input logic order,
                                                   input logic [3:0] word);
    logic [msl_curve_pkg::CONST_BITS-1:0] value;
    case (size)
      SZ_P384:
      value = msl_curve_pkg::CONST_ROM[order?msl_curve_pkg::C_P384_N : msl_curve_pkg::C_P384_P];
      SZ_P521:
      value = msl_curve_pkg::CONST_ROM[order?msl_curve_pkg::C_P521_N : msl_curve_pkg::C_P521_P];
      default:
      value = msl_curve_pkg::CONST_ROM[order?msl_curve_pkg::C_P256_N : msl_curve_pkg::C_P256_P];
    endcase
    return value[{word, 6'd0}+:64];
  endfunction

  // RSA KEY SLOT
  // Slot values in order, each a whole number of 8-word rows: p, q, d_p, d_q,
  // q_inv (h words each), N (s), R^2 mod p, R^2 mod q (h), R^2 mod N (s), and
  // one row with e and the n' values of p, q and N.
  typedef struct packed {
    ctx_addr_t  addr;       // context word of lane 0
    logic       tail;       // the row of e and the n' values
    logic       modulus;    // a row of N
    logic [2:0] bound_row;
  } slot_row_t;

  function automatic slot_row_t rsa_slot_row(input size_e size, input logic [5:0] row);
    slot_row_t dest;
    logic [8:0] word;
    logic [8:0] h;
    logic [8:0] s;
    logic [8:0] offset[9];
    word = {row, 3'd0};
    s = 9'(size_words(size));
    h = s >> 1;
    for (int k = 0; k < 5; k++) offset[k] = 9'(k) * h;  // p, q, d_p, d_q, q_inv
    offset[5] = 9'd5 * h + s;  // R^2 mod p
    offset[6] = 9'd6 * h + s;  // R^2 mod q
    offset[7] = 9'd7 * h + s;  // R^2 mod N
    offset[8] = 9'd7 * h + 9'd2 * s;  // e and n'
    dest = '0;
    if (word >= offset[8]) dest.tail = 1'b1;
    else if (word >= offset[7]) dest.addr = RSA_R2N_BASE + ctx_addr_t'(word - offset[7]);
    else if (word >= offset[6]) dest.addr = RSA_R2Q_BASE + ctx_addr_t'(word - offset[6]);
    else if (word >= offset[5]) dest.addr = RSA_R2P_BASE + ctx_addr_t'(word - offset[5]);
    else if (word >= 9'd5 * h) begin
      dest.addr = RSA_N_BASE + ctx_addr_t'(word - 9'd5 * h);
      dest.modulus = 1'b1;
      dest.bound_row = 3'((word - 9'd5 * h) >> 3);
    end else if (word >= offset[4]) dest.addr = RSA_QINV_BASE + ctx_addr_t'(word - offset[4]);
    else if (word >= offset[3]) dest.addr = RSA_DQ_BASE + ctx_addr_t'(word - offset[3]);
    else if (word >= offset[2]) dest.addr = RSA_DP_BASE + ctx_addr_t'(word - offset[2]);
    else if (word >= offset[1]) dest.addr = RSA_Q_BASE + ctx_addr_t'(word - offset[1]);
    else dest.addr = RSA_P_BASE + ctx_addr_t'(word);
    if (dest.tail) dest.addr = RSA_E_BASE;
    return dest;
  endfunction

  function automatic logic [5:0] slot_rows(input size_e size);
    logic [8:0] s;
    s = 9'(size_words(size));
    if (is_rsa(size)) return 6'((9'd7 * (s >> 1) + 9'd2 * s + 9'd4 + 9'd7) >> 3);
    return 6'((s + 9'd7) >> 3);
  endfunction

  // Decoded job, as queued for staging
  typedef struct packed {
    job_t    tag;
    func_t   func;
    opcode_e op;
    size_e   size;
    logic    key_in_slot;
    slot_t   slot;
    gen_t    gen;          // slot generation seen at decode
    addr_t   in_addr;
    addr_t   out_addr;
  } djob_t;

  typedef enum logic [1:0] {
    FIN_STAGED,  // context ready to start
    FIN_HOLD,    // ended early, status in the record
    FIN_DROP     // dropped by a function reset, no end
  } fin_kind_e;

  // Engine program result to job status
  function automatic status_e eng_to_status(input eng_status_e result);
    case (result)
      ENG_OK:            return STS_SUCCESS;
      ENG_ZERO_RESULT:   return STS_ZERO_RESULT;
      ENG_SIG_INVALID:   return STS_SIGNATURE_INVALID;
      ENG_INVALID_INPUT: return STS_INVALID_INPUT;
      default:           return STS_FAULT;
    endcase
  endfunction

endpackage
