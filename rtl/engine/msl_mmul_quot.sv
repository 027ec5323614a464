// Quotient digit m = (x + y) * n' + a * c mod 2^WORD_BITS, three stages
module msl_mmul_quot #(
    parameter int unsigned WORD_BITS = 64
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic [WORD_BITS-1:0] t0_sum,     // t_0 in carry-save form
    input  logic [WORD_BITS-1:0] t0_carry,
    input  logic [WORD_BITS-1:0] n_prime,
    input  logic [WORD_BITS-1:0] a_times_c,  // one cycle after t_0
    output logic [WORD_BITS-1:0] quotient    // combinational, two cycles after t_0
);

  localparam int unsigned DIGIT_BITS = 16;
  localparam int unsigned DIGITS = WORD_BITS / DIGIT_BITS;
  localparam int unsigned PAIRS = DIGITS * (DIGITS + 1) / 2;  // digit pairs below the word
  localparam int unsigned TOP_SHIFT = DIGITS - 1;  // largest digit shift below the word
  localparam int unsigned EVEN_WORDS = TOP_SHIFT - (TOP_SHIFT & 1) + 1;
  localparam int unsigned ODD_WORDS = (DIGITS > 1) ? TOP_SHIFT - (DIGITS & 1) + 1 : 0;
  localparam int unsigned TERMS = EVEN_WORDS + ODD_WORDS + 1;

  typedef logic [WORD_BITS-1:0] word_t;

  word_t                    t0;
  word_t                    t0_q;
  word_t                    n_prime_q;
  word_t                    a_times_c_q;
  logic  [2*DIGIT_BITS-1:0] products    [PAIRS];
  logic  [2*DIGIT_BITS-1:0] partial_q   [PAIRS];
  word_t                    placed      [TERMS];
  word_t                    pair_terms  [    2];

  // STAGE 1: t_0 RESOLVED
  msl_mmul_add #(
      .WIDTH(WORD_BITS)
  ) u_t0_add (
      .in_x(t0_sum),
      .in_y(t0_carry),
      .sum (t0)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      t0_q      <= '0;
      n_prime_q <= '0;
    end else begin
      t0_q      <= t0;
      n_prime_q <= n_prime;
    end
  end

  // STAGE 2: LOW-HALF DIGIT PRODUCTS
  always_ff @(posedge clk) begin
    if (!rst_n || clear) a_times_c_q <= '0;
    else a_times_c_q <= a_times_c;
  end

  for (genvar u = 0; u < DIGITS; u++) begin : g_row
    for (genvar v = 0; v < DIGITS - u; v++) begin : g_digit
      localparam int unsigned TERM = u * DIGITS - u * (u - 1) / 2 + v;

      msl_mmul_digit #(
          .DIGIT_BITS(DIGIT_BITS)
      ) u_digit (
          .op_x   (t0_q[u*DIGIT_BITS+:DIGIT_BITS]),
          .op_y   (n_prime_q[v*DIGIT_BITS+:DIGIT_BITS]),
          .product(products[TERM])
      );
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned term = 0; term < PAIRS; term++) begin
      if (!rst_n || clear) partial_q[term] <= '0;
      else partial_q[term] <= products[term];
    end
  end

  // STAGE 3: REDUCTION WITH a * c AND PREFIX ADD
  // Products two digits apart do not overlap, so they share a word, and the tree takes eight
  // terms rather than eleven.
  always_comb begin
    int unsigned term;
    for (int unsigned word = 0; word < TERMS; word++) placed[word] = '0;
    term = 0;
    for (int unsigned u = 0; u < DIGITS; u++) begin
      for (int unsigned v = 0; v < DIGITS - u; v++) begin
        if (((u + v) & 1) == 0) begin
          placed[u] = placed[u] | word_t'({{WORD_BITS{1'b0}}, partial_q[term]} << (DIGIT_BITS * (u + v)));
        end else begin
          placed[EVEN_WORDS+u] = placed[EVEN_WORDS+u]
              | word_t'({{WORD_BITS{1'b0}}, partial_q[term]} << (DIGIT_BITS * (u + v)));
        end
        term = term + 1;
      end
    end
    placed[TERMS-1] = a_times_c_q;
  end

  msl_mmul_csa #(
      .WIDTH  (WORD_BITS),
      .INPUTS (TERMS),
      .OUTPUTS(2)
  ) u_tree (
      .in_terms (placed),
      .out_terms(pair_terms)
  );

  msl_mmul_add #(
      .WIDTH(WORD_BITS)
  ) u_add (
      .in_x(pair_terms[0]),
      .in_y(pair_terms[1]),
      .sum (quotient)
  );

endmodule
