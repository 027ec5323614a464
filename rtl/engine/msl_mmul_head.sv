// Word 0 of a result from the window of its last iteration's beat 0, ahead of the resolve pipe
module msl_mmul_head #(
    parameter int unsigned WORD_BITS = 64,
    parameter int unsigned LANES = 8,
    parameter int unsigned ACC_BITS = WORD_BITS + 5
) (
    input  logic [ ACC_BITS-1:0] win_sum     [LANES/2+2],
    input  logic [ ACC_BITS-1:0] win_carry   [LANES/2+2],
    input  logic [WORD_BITS-1:0] modulus_low,              // n_0
    input  logic [          1:0] modulus_next,             // low bits of n_1
    input  logic [          1:0] n_prime_low,
    output logic [WORD_BITS-1:0] word0
);

  localparam int unsigned WIDTH = WORD_BITS + 2;
  localparam int unsigned TERMS = 9;
  localparam int unsigned PICKS = 2;
  localparam int unsigned PICK_BITS = WORD_BITS / PICKS;

  typedef logic [WIDTH-1:0] wide_t;

  // Positions 0 and 1 of the result before the guard step sit at window words 2 and 3. Their
  // terms are those of the resolve pipe's first stage for beat 0, so both give the same word.
  logic  [WORD_BITS-1:0] lo_sum         [    2];
  logic  [WORD_BITS-1:0] lo_carry       [    2];
  logic  [          1:0] below_bits;
  logic                  below_nonzero;
  logic  [          1:0] low_bits;
  logic  [          1:0] quotient       [PICKS];
  wide_t                 terms          [TERMS];
  wide_t                 pair           [    2];
  wide_t                 modulus;
  wide_t                 candidate_terms[    4] [4];
  wide_t                 candidate_pair [    4] [2];

  always_comb begin
    for (int unsigned position = 0; position < 2; position++) begin
      lo_sum[position]   = win_sum[2+position][WORD_BITS-1:0];
      lo_carry[position] = win_carry[2+position][WORD_BITS-1:0];
    end
    below_nonzero = win_sum[1][WORD_BITS-1:0] != '0;
    below_bits = win_sum[1][WORD_BITS+1:WORD_BITS] + win_carry[1][WORD_BITS+1:WORD_BITS];

    // RADIX-4 QUOTIENT, ONE FORM FOR EACH HALF OF THE WORD
    // q = T n' mod 4, and n' = -N mod 4 for every odd modulus. The low half selects by the
    // first form and the high half by the second. The two forms differ for an even modulus, so
    // synthesis keeps two select drivers, each with half the fanout of a shared one.
    low_bits = lo_sum[0][1:0] + lo_carry[0][1:0] + below_bits + {1'b0, below_nonzero};
    quotient[0] = 2'(low_bits * n_prime_low);
    quotient[1] = 2'(2'd0 - 2'(low_bits * modulus_low[1:0]));

    // POSITION 0
    terms[0] = wide_t'(lo_sum[0]);
    terms[1] = wide_t'(lo_carry[0]);
    terms[2] = wide_t'(win_sum[1][ACC_BITS-1:WORD_BITS]);
    terms[3] = wide_t'(win_carry[1][ACC_BITS-1:WORD_BITS]);
    terms[4] = wide_t'(below_nonzero);

    // POSITION 1, two bits
    terms[5] = {lo_sum[1][1:0], {WORD_BITS{1'b0}}};
    terms[6] = {lo_carry[1][1:0], {WORD_BITS{1'b0}}};
    terms[7] = {win_sum[2][WORD_BITS+1:WORD_BITS], {WORD_BITS{1'b0}}};
    terms[8] = {win_carry[2][WORD_BITS+1:WORD_BITS], {WORD_BITS{1'b0}}};
  end

  msl_mmul_csa #(
      .WIDTH  (WIDTH),
      .INPUTS (TERMS),
      .OUTPUTS(2)
  ) u_tree (
      .in_terms (terms),
      .out_terms(pair)
  );

  // CANDIDATES FOR EVERY QUOTIENT
  // The four sums T + j N are formed side by side and q picks one at the end, because q drives
  // wide selects that would otherwise sit in front of the adder.
  wide_t total[4];

  assign modulus = {modulus_next, modulus_low};

  always_comb begin
    for (int unsigned j = 0; j < 4; j++) begin
      candidate_terms[j][0] = pair[0];
      candidate_terms[j][1] = pair[1];
      candidate_terms[j][2] = j[0] ? modulus : '0;
      candidate_terms[j][3] = j[1] ? (modulus << 1) : '0;
    end
  end

  for (genvar j = 0; j < 4; j++) begin : g_candidate
    msl_mmul_csa #(
        .WIDTH  (WIDTH),
        .INPUTS (4),
        .OUTPUTS(2)
    ) u_tree (
        .in_terms (candidate_terms[j]),
        .out_terms(candidate_pair[j])
    );

    msl_mmul_add #(
        .WIDTH(WIDTH)
    ) u_add (
        .in_x(candidate_pair[j][0]),
        .in_y(candidate_pair[j][1]),
        .sum (total[j])
    );
  end

  // the two low bits of the chosen sum are zero by the choice of q
  always_comb begin
    for (int unsigned pick = 0; pick < PICKS; pick++) begin
      word0[pick*PICK_BITS+:PICK_BITS] = total[quotient[pick]][2+pick*PICK_BITS+:PICK_BITS];
    end
  end

endmodule
