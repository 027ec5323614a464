// Shared types, sizes, opcodes, status codes and formats of the block
package msl_pkg;

  // BLOCK DIMENSIONS
  localparam int unsigned NUM_FUNCS = 64;
  localparam int unsigned NUM_QUEUES = 64;
  localparam int unsigned NUM_JOBS = 16;
  localparam int unsigned MAX_ENGINES = 4;  // AXI ID map and context indices are sized for this
  localparam int unsigned NUM_CTX = 2;  // contexts per engine
  localparam int unsigned NUM_SLOTS = 32;
  localparam int unsigned SLOT_WORDS = 384;

  localparam int unsigned FUNC_BITS = 6;
  localparam int unsigned QUEUE_BITS = 6;
  localparam int unsigned JOB_BITS = 4;
  localparam int unsigned SLOT_BITS = 5;
  localparam int unsigned RING_IDX_BITS = 12;  // rings of up to 4,096 entries
  localparam int unsigned MIN_LOG2_SIZE = 2;
  localparam int unsigned MAX_LOG2_SIZE = 12;

  typedef logic [FUNC_BITS-1:0] func_t;
  typedef logic [QUEUE_BITS-1:0] queue_t;
  typedef logic [JOB_BITS-1:0] job_t;
  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [RING_IDX_BITS-1:0] ring_idx_t;

  // HOST BUSES
  localparam int unsigned AXIL_ADDR_BITS = 18;
  localparam int unsigned AXIL_DATA_BITS = 32;
  localparam int unsigned AXI_ADDR_BITS = 64;
  localparam int unsigned AXI_DATA_BITS = 128;
  localparam int unsigned AXI_STRB_BITS = AXI_DATA_BITS / 8;
  localparam int unsigned AXI_ID_BITS = 4;
  localparam int unsigned AXI_USER_BITS = FUNC_BITS;
  localparam int unsigned AXI_MAX_READS = 16;
  localparam int unsigned AXI_MAX_WRITES = 8;

  typedef logic [AXI_ADDR_BITS-1:0] addr_t;
  typedef logic [AXI_ID_BITS-1:0] axi_id_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // AXI IDs: the descriptor fetcher and the completion writer use ID 0,
  // staging reads and result writes of context c of engine e use 1 + 2e + c
  localparam axi_id_t AXI_ID_QM = '0;

  function automatic axi_id_t ctx_axi_id(input int unsigned engine, input int unsigned ctx);
    return axi_id_t'(1 + NUM_CTX * engine + ctx);
  endfunction

  // OPERANDS
  localparam int unsigned MAX_FIELD_BYTES = 512;
  localparam int unsigned FIELD_BYTES_BITS = 10;  // 1..512
  typedef logic [FIELD_BYTES_BITS-1:0] field_bytes_t;

  // OPCODES
  typedef enum logic [7:0] {
    OP_ECDSA_SIGN   = 8'h01,
    OP_ECDSA_VERIFY = 8'h02,
    OP_EC_KEYGEN    = 8'h03,
    OP_ECDH         = 8'h04,
    OP_X25519       = 8'h05,
    OP_RSA_CRT_SIGN = 8'h06,
    OP_RSA_PUBLIC   = 8'h07,
    OP_KEY_LOAD     = 8'h08
  } opcode_e;

  // SIZE CODES
  typedef enum logic [7:0] {
    SZ_P256    = 8'h00,
    SZ_P384    = 8'h01,
    SZ_P521    = 8'h02,
    SZ_X25519  = 8'h03,
    SZ_RSA2048 = 8'h04,
    SZ_RSA3072 = 8'h05,
    SZ_RSA4096 = 8'h06
  } size_e;

  // Key types recorded in a slot: size code + 1, zero for an empty slot
  typedef logic [3:0] key_type_t;
  localparam key_type_t KEY_NONE = 4'd0;

  function automatic key_type_t key_type_of(input size_e size);
    case (size)
      SZ_P256:    return key_type_t'(1);
      SZ_P384:    return key_type_t'(2);
      SZ_P521:    return key_type_t'(3);
      SZ_X25519:  return key_type_t'(4);
      SZ_RSA2048: return key_type_t'(5);
      SZ_RSA3072: return key_type_t'(6);
      SZ_RSA4096: return key_type_t'(7);
      default:    return KEY_NONE;
    endcase
  endfunction

  // Field length in bytes of one operand of a size class
  function automatic field_bytes_t field_bytes(input size_e size);
    case (size)
      SZ_P256:    return field_bytes_t'(32);
      SZ_P384:    return field_bytes_t'(48);
      SZ_P521:    return field_bytes_t'(66);
      SZ_X25519:  return field_bytes_t'(32);
      SZ_RSA2048: return field_bytes_t'(256);
      SZ_RSA3072: return field_bytes_t'(384);
      SZ_RSA4096: return field_bytes_t'(512);
      default:    return field_bytes_t'(0);
    endcase
  endfunction

  // Data words (64 bits) of a value of a size class, guard word excluded
  function automatic logic [6:0] size_words(input size_e size);
    case (size)
      SZ_P256:    return 7'd4;
      SZ_P384:    return 7'd6;
      SZ_P521:    return 7'd9;
      SZ_X25519:  return 7'd4;
      SZ_RSA2048: return 7'd32;
      SZ_RSA3072: return 7'd48;
      SZ_RSA4096: return 7'd64;
      default:    return 7'd0;
    endcase
  endfunction

  // STATUS CODES
  typedef enum logic [7:0] {
    STS_SUCCESS           = 8'h00,
    STS_INVALID_OPCODE    = 8'h01,
    STS_INVALID_SIZE      = 8'h02,
    STS_INVALID_LENGTH    = 8'h03,
    STS_RESERVED_FIELD    = 8'h04,
    STS_KEY_ACCESS        = 8'h05,
    STS_PERMISSION        = 8'h06,
    STS_INVALID_INPUT     = 8'h07,
    STS_DESC_ERROR        = 8'h08,
    STS_DMA_ERROR         = 8'h09,
    STS_FAULT             = 8'h0A,
    STS_ZERO_RESULT       = 8'h0B,
    STS_SIGNATURE_INVALID = 8'h0C,
    STS_KEY_REVOKED       = 8'h0D,
    STS_TAMPER            = 8'h0E,
    STS_NOT_SUPPORTED     = 8'h0F
  } status_e;

  // DESCRIPTOR (64 bytes, little-endian fields, byte 0 in bits 7:0)
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_BITS = 8 * DESC_BYTES;

  typedef struct packed {
    logic [191:0] reserved_hi;  // bytes 40..63
    logic [63:0]  owner_mask;   // bytes 32..39, KEY_LOAD only, reserved otherwise
    addr_t        out_addr;     // bytes 24..31
    logic [31:0]  out_len;      // bytes 20..23
    logic [31:0]  in_len;       // bytes 16..19
    addr_t        in_addr;      // bytes 8..15
    logic [31:0]  tag;          // bytes 4..7
    logic [2:0]   slot_rsvd;    // byte 3 bits 7:5
    slot_t        slot;         // byte 3 bits 4:0
    logic [6:0]   flags_rsvd;   // byte 2 bits 7:1
    logic         key_in_slot;  // byte 2 bit 0
    logic [7:0]   size;         // byte 1
    logic [7:0]   opcode;       // byte 0
  } desc_t;

  // COMPLETION (16 bytes, written as one beat)
  localparam int unsigned CPL_BYTES = 16;

  typedef struct packed {
    logic [6:0]  rsvd_phase;  // byte 15 bits 7:1
    logic        phase;       // byte 15 bit 0
    logic [55:0] rsvd;        // bytes 8..14
    logic [7:0]  status;      // byte 7
    logic [7:0]  queue_num;   // byte 6
    logic [15:0] sq_head;     // bytes 4..5
    logic [31:0] tag;         // bytes 0..3
  } cpl_t;

  // CONTEXT STAGING MAP (64-bit word addresses in a context)
  localparam int unsigned CTX_WORDS = 1024;
  localparam int unsigned CTX_ADDR_BITS = 10;
  localparam int unsigned CTX_BANKS = 8;
  typedef logic [CTX_ADDR_BITS-1:0] ctx_addr_t;

  localparam ctx_addr_t EC_IN_BASE = 10'd0;  // input field k at EC_IN_BASE + EC_FIELD_STRIDE * k
  localparam ctx_addr_t EC_KEY_BASE = 10'd128;  // private scalar, from a slot or inline
  localparam ctx_addr_t EC_ENT_BASE = 10'd144;  // entropy words in stream order
  localparam ctx_addr_t EC_OUT_BASE = 10'd160;  // result field k at EC_OUT_BASE + EC_FIELD_STRIDE * k
  localparam int unsigned EC_FIELD_STRIDE = 16;
  localparam int unsigned EC_ENT_MAX = 16;

  // Entropy words staged per job
  function automatic logic [4:0] entropy_words(input opcode_e op, input size_e size);
    logic [4:0] seed_words;
    seed_words = 5'(size_words(size)) + 5'd1;  // size + 64 bits for the nonce
    case (op)
      OP_ECDSA_SIGN:   return seed_words + 5'd1;  // nonce seed, then the blinding word
      OP_EC_KEYGEN:    return 5'd1;
      OP_ECDH:         return 5'd1;
      OP_X25519:       return 5'd1;
      OP_RSA_CRT_SIGN: return 5'd2;
      default:         return 5'd0;
    endcase
  endfunction

  // ENGINE PROGRAM RESULT CODES (engine to dispatcher)
  typedef enum logic [2:0] {
    ENG_OK            = 3'd0,
    ENG_FAULT         = 3'd1,
    ENG_ZERO_RESULT   = 3'd2,
    ENG_SIG_INVALID   = 3'd3,
    ENG_INVALID_INPUT = 3'd4,
    ENG_ABORTED       = 3'd5
  } eng_status_e;

  localparam int unsigned REMAINING_BITS = 22;  // programs of up to 4 million cycles (RSA-4096 sign)

  // ENGINE UNIT COMMANDS
  localparam int unsigned TAG_BITS = 5;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [6:0] words_t;  // data words, guard word excluded, 1..64

  typedef enum logic [2:0] {
    MUL_AB    = 3'd0,  // dst = A*B*R^-1 mod N, in [0, 2N)
    MUL_ABPC  = 3'd1,  // dst = A*B*R^-1 + C, through the add/subtract unit
    MUL_ABMC  = 3'd2,  // dst = A*B*R^-1 - C, through the add/subtract unit
    MUL_LDMOD = 3'd3,  // load cache entry mod_sel from N at src_a and n' at src_b
    MUL_CLEAR = 3'd4   // clear the modulus cache, accumulators and forwarding state
  } mul_op_e;

  typedef struct packed {
    mul_op_e   op;
    ctx_addr_t dst;
    ctx_addr_t src_a;
    ctx_addr_t src_b;
    ctx_addr_t src_c;
    logic      mod_sel;
    words_t    words;
    tag_t      tag;
  } mul_cmd_t;

  typedef enum logic [3:0] {
    AS_ADD   = 4'd0,  // a + b, select rule into [0, 2N)
    AS_SUB   = 4'd1,  // a - b, select rule into [0, 2N)
    AS_DBL   = 4'd2,  // a + a
    AS_COPY  = 4'd3,  // a
    AS_LDZ   = 4'd4,  // zero
    AS_LDC   = 4'd5,  // constant imm from the constant table
    AS_SEL   = 4'd6,  // secret bit ? b : a
    AS_SCAN  = 4'd7,  // table scan by the scalar unit's digit
    AS_CANON = 4'd8,  // a into [0, N)
    AS_CMP   = 4'd9,  // public compare, flag = (a < b)
    AS_CLEAR = 4'd10  // clear internal state
  } as_op_e;

  typedef struct packed {
    as_op_e     op;
    ctx_addr_t  dst;
    ctx_addr_t  src_a;
    ctx_addr_t  src_b;
    logic       mod_sel;
    words_t     words;
    logic [9:0] imm;      // constant index, scan shape or flags
    tag_t       tag;
  } as_cmd_t;

  typedef enum logic [2:0] {
    SC_BLIND  = 3'd0,  // k' = k + r * m into scalar register dst[0]
    SC_DIGIT  = 3'd1,  // signed radix-16 Booth digit at window imm
    SC_NIBBLE = 3'd2,  // plain nibble at window imm
    SC_BIT    = 3'd3,  // bit imm as the secret select bit
    SC_CLEAR  = 3'd4,
    SC_PAIR   = 3'd5,  // plain 2-bit digit at window imm
    SC_NINV   = 3'd6,  // word at src_m = -(word at src_k)^-1 mod 2^64
    SC_LOWMUL = 3'd7   // word at src_m = low word of (word at src_k) * (word at src_r)
  } sc_op_e;

  typedef struct packed {
    sc_op_e     op;
    ctx_addr_t  src_k;
    ctx_addr_t  src_r;
    ctx_addr_t  src_m;
    logic       reg_sel;  // scalar register
    words_t     words;
    logic [9:0] imm;
    tag_t       tag;
  } sc_cmd_t;

  // Signed digit from the scalar unit to the table scan and select
  typedef struct packed {
    logic       negative;
    logic [3:0] magnitude;  // 0..8
  } digit_t;

endpackage
