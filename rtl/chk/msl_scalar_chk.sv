// Blinding overflow and digit token checks for msl_scalar
module msl_scalar_chk
  import msl_pkg::*;
#(
    parameter int unsigned WORD_BITS  = 64,
    parameter int unsigned IDX_BITS   = 6,
    parameter int unsigned DIGIT_BITS = 16,
    parameter int unsigned MAX_WORDS  = 32,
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
    input logic    [ WORD_BITS-1:0] word_result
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

endmodule

bind msl_scalar msl_scalar_chk #(
    .WORD_BITS (WORD_BITS),
    .IDX_BITS  (IDX_BITS),
    .DIGIT_BITS(DIGIT_BITS),
    .MAX_WORDS (MAX_WORDS),
    .NIB_BITS  (NIB_BITS),
    .PAIR_BITS (PAIR_BITS)
) u_msl_scalar_chk (.*);
