// KEY SLOT STATE
typedef enum int {
  SLOT_EMPTY,
  SLOT_LOADING,
  SLOT_VALID
} msl_tb_slot_state_e;

// TRANSACTION-LEVEL REFERENCE MODEL
class msl_tb_model;
  msl_tb_slot_state_e slot_state[32];
  bit [3:0] slot_type[32];
  bit [63:0] slot_owner[32];
  bit [255:0] slot_key[32];
  bit tamper;

  function void reset();
    for (int s = 0; s < 32; s++) begin
      slot_state[s] = SLOT_EMPTY;
      slot_type[s]  = 0;
      slot_owner[s] = 0;
      slot_key[s]   = 0;
    end
  endfunction

  function new();
    reset();
  endfunction

  // sizes allowed per opcode
  static function bit size_valid(bit [7:0] opcode, bit [7:0] size);
    case (opcode)
      8'h01, 8'h02, 8'h03, 8'h04: return size <= 8'd2;
      8'h05: return size == 8'd3;
      8'h06, 8'h07: return size >= 8'd4 && size <= 8'd6;
      8'h08: return size <= 8'd6;
      default: return 0;
    endcase
  endfunction

  // Pairs with a program, as the specification lists them: every EC opcode at
  // P-256, P-384 and P-521, X25519, both RSA opcodes at the three RSA sizes, and
  // KEY_LOAD at every size
  function bit implemented(bit [7:0] opcode, bit [7:0] size);
    case (opcode)
      8'h01, 8'h02, 8'h03, 8'h04: return size inside {8'd0, 8'd1, 8'd2};
      8'h05: return size == 8'd3;
      8'h06, 8'h07: return size inside {8'd4, 8'd5, 8'd6};
      8'h08: return size inside {8'd0, 8'd1, 8'd2, 8'd3, 8'd4, 8'd5, 8'd6};
      default: return 0;
    endcase
  endfunction

  static function int field_bytes(bit [7:0] size);
    case (size)
      8'd0: return 32;
      8'd1: return 48;
      8'd2: return 66;
      8'd3: return 32;
      8'd4: return 256;
      8'd5: return 384;
      8'd6: return 512;
      default: return 0;
    endcase
  endfunction

  static function bit is_rsa(bit [7:0] size);
    return size >= 8'd4 && size <= 8'd6;
  endfunction

  static function bit [3:0] key_type(bit [7:0] size);
    return 4'(size + 1);
  endfunction

  static function int in_len(bit [7:0] opcode, bit [7:0] size, bit key_in_slot);
    int field = field_bytes(size);
    int key = key_in_slot ? 0 : field;
    case (opcode)
      8'h01:   return field + key;
      8'h02:   return 5 * field;
      8'h03:   return key;
      8'h04:   return 2 * field + key;
      8'h05:   return field + key;
      8'h06:   return field;
      8'h07:   return 2 * field + 4;
      8'h08:   return is_rsa(size) ? 7 * field / 2 + 4 : field;
      default: return 0;
    endcase
  endfunction

  static function int out_len(bit [7:0] opcode, bit [7:0] size);
    int field = field_bytes(size);
    case (opcode)
      8'h01, 8'h03: return 2 * field;
      8'h04, 8'h05, 8'h06, 8'h07: return field;
      default: return 0;
    endcase
  endfunction

  // Decode outcome in the order of the specification. SUCCESS means the job
  // passes decode and goes on to staging.
  function bit [7:0] decode(msl_pkg::desc_t desc, int func);
    bit is_load = (desc.opcode == 8'h08);
    if (desc.opcode < 8'h01 || desc.opcode > 8'h08) return 8'h01;
    if (desc.flags_rsvd != 0 || desc.slot_rsvd != 0 || desc.reserved_hi != 0) return 8'h04;
    if (!is_load && desc.owner_mask != 0) return 8'h04;
    if (!desc.key_in_slot && !is_load && desc.slot != 0) return 8'h04;
    if (is_load && desc.key_in_slot) return 8'h04;
    if (!size_valid(desc.opcode, desc.size)) return 8'h02;
    if (!implemented(desc.opcode, desc.size)) return 8'h0F;
    if (is_load && func != 0) return 8'h06;
    if (desc.in_len != 32'(in_len(
            desc.opcode, desc.size, desc.key_in_slot
        )) || desc.out_len != 32'(out_len(
            desc.opcode, desc.size
        )))
      return 8'h03;
    if (tamper && (is_load || desc.key_in_slot)) return 8'h0E;
    if (desc.opcode == 8'h06 && !desc.key_in_slot) return 8'h05;
    if (desc.key_in_slot) begin
      int s = int'(desc.slot);
      if (slot_state[s] != SLOT_VALID || !slot_owner[s][func] || slot_type[s] != key_type(
              desc.size
          ))
        return 8'h05;
    end
    if (is_load && slot_state[int'(desc.slot)] != SLOT_EMPTY) return 8'h05;
    return 8'h00;
  endfunction

  // Outcome of a P-256 job that passed decode, given its staged private key
  static function bit [7:0] staging(bit [255:0] d, bit inline_key);
    if (inline_key && (d == 0 || d >= P256_N)) return 8'h07;
    return 8'h00;
  endfunction

  // RANGE CHECKS
  // A private key of a NIST curve, inline or loaded
  static function bit [7:0] ec_scalar_status(int curve, num_t d);
    num_t n = ec_order(curve);
    return (d == 0 || d >= n) ? 8'h07 : 8'h00;
  endfunction

  static function bit ec_coordinate_ok(int curve, num_t x);
    return x < ec_prime(curve);
  endfunction

  static function bit [7:0] ec_signature_status(int curve, num_t r, num_t s);
    num_t n = ec_order(curve);
    return (r == 0 || r >= n || s == 0 || s >= n) ? 8'h07 : 8'h00;
  endfunction

  // The top 64-bit word of N is taken at the job's size.
  static function bit [7:0] rsa_public_status(bit [7:0] size, num_t modulus, bit [31:0] e, num_t m);
    int bits = 8 * field_bytes(size);
    if (m >= modulus || !modulus[0] || modulus[bits-64+:64] == 0 || !e[0] || e == 1) return 8'h07;
    return 8'h00;
  endfunction

  // KEY_LOAD effects
  function void load_reserved(int s, bit [63:0] owner);
    slot_state[s] = SLOT_LOADING;
    slot_owner[s] = owner;
  endfunction

  function void load_done(int s, bit [255:0] key, bit ok);
    if (ok) begin
      slot_state[s] = SLOT_VALID;
      slot_type[s]  = 4'd1;
      slot_key[s]   = key;
    end else begin
      zeroize(s);
    end
  endfunction

  // A load at any size: the slot takes the key type of the size
  function void load_done_size(int s, bit [7:0] size, bit ok);
    if (ok) begin
      slot_state[s] = SLOT_VALID;
      slot_type[s]  = key_type(size);
    end else begin
      zeroize(s);
    end
  endfunction

  function void zeroize(int s);
    slot_state[s] = SLOT_EMPTY;
    slot_type[s]  = 0;
    slot_owner[s] = 0;
    slot_key[s]   = 0;
  endfunction

  function void flr(int f);
    for (int s = 0; s < 32; s++) begin
      if (f == 0 || slot_owner[s][f]) zeroize(s);
    end
  endfunction

  // SLOT_STATUS without the generation
  function bit [15:0] slot_status_low(int s);
    bit [15:0] value = 0;
    value[0]   = (slot_state[s] == SLOT_VALID);
    value[1]   = (slot_state[s] == SLOT_LOADING);
    value[7:4] = (slot_state[s] == SLOT_VALID) ? slot_type[s] : 4'd0;
    return value;
  endfunction
endclass
