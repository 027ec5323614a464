// Blinding overflow, digit token and residue checks for msl_scalar
module msl_scalar_chk
  import msl_pkg::*;
#(
    parameter int unsigned WORD_BITS  = 64,
    parameter int unsigned IDX_BITS   = 6,
    parameter int unsigned DIGIT_BITS = 16,
    parameter int unsigned MAX_WORDS  = 32,
    parameter int unsigned REG_WORDS  = 33,
    parameter int unsigned PARTS      = 4,
    parameter int unsigned NIB_BITS   = 4,
    parameter int unsigned PAIR_BITS  = 5
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     abort,
    /* verilator lint_off UNUSEDSIGNAL */
    input sc_cmd_t                  cur,
    input sc_cmd_t                  new_cmd,      // only the word count is checked
    input logic    [ WORD_BITS+1:0] s4_total,     // only the carry bits are checked
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     s3_valid,
    input logic    [  IDX_BITS-1:0] s3_iter,
    input logic    [DIGIT_BITS-1:0] s3_high,
    input logic                     tok_valid,
    input logic                     tok_take,
    input logic                     d1_valid,
    input logic                     accept,
    input logic                     word_store,
    input logic    [ WORD_BITS-1:0] word_addend,
    input logic    [ WORD_BITS-1:0] word_result,

    // secret state
    input logic                                                            clear_all,
    input logic   [             NUM_CTX-1:0][REG_WORDS-1:0][WORD_BITS-1:0] sreg,
    input logic   [           MAX_WORDS-1:0][WORD_BITS-1:0]                mbuf,
    input logic   [           WORD_BITS-1:0]                               rword,
    input logic   [           WORD_BITS-1:0]                               m_prev,
    input logic   [           WORD_BITS-1:0]                               s0_shifted,
    input logic   [          DIGIT_BITS-1:0]                               s0_rdigit,
    input logic   [        2*DIGIT_BITS-1:0]                               s1_part    [PARTS],
    input logic   [WORD_BITS+DIGIT_BITS-1:0]                               s2_prod,
    input logic   [             WORD_BITS:0]                               s3_sum,
    input logic   [                     1:0]                               carry_low,
    input logic   [          DIGIT_BITS-1:0]                               carry_high,
    input logic   [           WORD_BITS-1:0]                               word_acc,
    input logic   [           WORD_BITS-1:0]                               word_bits,
    input logic   [           WORD_BITS-1:0]                               d1_word,
    input logic                                                            d1_below,
    input digit_t                                                          digit_value,
    input logic                                                            digit_bit
);

  // k + r m fits one word above k, so the top word of every pass carries nothing out
  blind_fits :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      s3_valid && s3_iter == IDX_BITS'(cur.words) |-> s4_total[WORD_BITS+1:WORD_BITS] == '0 &&
      s3_high == '0);

  blind_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && new_cmd.op == SC_BLIND |-> new_cmd.words != '0 && int'(new_cmd.words) <= MAX_WORDS);

  // A plain digit never reads past the top word of the register
  plain_window_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && new_cmd.op inside {SC_NIBBLE, SC_PAIR} |->
      ((new_cmd.op == SC_PAIR) ? (int'(new_cmd.imm) >> PAIR_BITS) : (int'(new_cmd.imm) >> NIB_BITS))
      <= int'(MAX_WORDS));

  token_held :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      tok_valid && !tok_take |=> tok_valid);

  // x n' = -1 mod 2^WORD_BITS for every odd x
  word_inverse :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      word_store && cur.op == SC_NINV && word_addend[0] |->
      WORD_BITS'(word_addend * word_result + WORD_BITS'(1)) == '0);

  no_accept_while_digit_pending :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !d1_valid);

  // RESIDUE
  // An abort (FLR, tamper or a failed job) and the clear at the end of every
  // job both leave nothing of the scalar, the blinding word or the modulus.
  logic parts_left;

  always_comb begin
    parts_left = 1'b0;
    for (int unsigned j = 0; j < PARTS; j++) parts_left |= (s1_part[j] != '0);
  end

  clear_leaves_no_scalar :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_all |=> !(|sreg) && !(|mbuf) && rword == '0);

  clear_leaves_no_product :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_all |=> m_prev == '0 && s0_shifted == '0 && s0_rdigit == '0 && !parts_left &&
      s2_prod == '0 && s3_sum == '0 && s3_high == '0 && carry_low == '0 && carry_high == '0);

  clear_leaves_no_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_all |=> word_acc == '0 && word_addend == '0 && word_bits == '0);

  clear_leaves_no_digit :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_all |=> d1_word == '0 && !d1_below && digit_value == '0 && !digit_bit && !tok_valid &&
      !d1_valid);

  // A taken token is wiped, so no digit waits at the port between commands
  taken_token_wiped :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_take |=> !tok_valid && digit_value == '0 && !digit_bit);

endmodule

bind msl_scalar msl_scalar_chk #(
    .WORD_BITS (WORD_BITS),
    .IDX_BITS  (IDX_BITS),
    .DIGIT_BITS(DIGIT_BITS),
    .MAX_WORDS (MAX_WORDS),
    .REG_WORDS (REG_WORDS),
    .PARTS     (PARTS),
    .NIB_BITS  (NIB_BITS),
    .PAIR_BITS (PAIR_BITS)
) u_msl_scalar_chk (
    .digit_value(digit.digit),
    .digit_bit  (digit.bit_value),
    .*
);
