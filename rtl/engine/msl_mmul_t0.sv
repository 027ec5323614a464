// t_0 of the next frame in carry-save form, from the low words of the accumulator window
module msl_mmul_t0 #(
    parameter int unsigned WORD_BITS = 64,
    parameter int unsigned ACC_BITS  = WORD_BITS + 5,
    parameter int unsigned WORDS     = 3
) (
    input  logic [ ACC_BITS-1:0] win_sum  [WORDS],
    input  logic [ ACC_BITS-1:0] win_carry[WORDS],
    input  logic                 below,             // t_0 sits one word lower in the window
    output logic [WORD_BITS-1:0] t0_sum,
    output logic [WORD_BITS-1:0] t0_carry
);

  typedef logic [WORD_BITS-1:0] word_t;

  word_t terms[5];
  word_t pair [2];

  // word 1 of the frame plus the carry out of word 0
  always_comb begin
    terms[0] = win_sum[2-below][WORD_BITS-1:0];
    terms[1] = win_carry[2-below][WORD_BITS-1:0];
    terms[2] = word_t'(win_sum[1-below][ACC_BITS-1:WORD_BITS]);
    terms[3] = word_t'(win_carry[1-below][ACC_BITS-1:WORD_BITS]);
    terms[4] = word_t'(win_sum[1-below][WORD_BITS-1:0] != '0);
  end

  msl_mmul_csa #(
      .WIDTH  (WORD_BITS),
      .INPUTS (5),
      .OUTPUTS(2)
  ) u_tree (
      .in_terms (terms),
      .out_terms(pair)
  );

  assign t0_sum   = pair[0];
  assign t0_carry = pair[1];

endmodule
