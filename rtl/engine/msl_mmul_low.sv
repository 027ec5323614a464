// Low word of a word product, x * y mod 2^WORD_BITS, three stages
module msl_mmul_low #(
    parameter int unsigned WORD_BITS = 64
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic [WORD_BITS-1:0] op_x,
    input  logic [WORD_BITS-1:0] op_y,
    output logic [WORD_BITS-1:0] product  // combinational, two cycles after the inputs
);

  localparam int unsigned DIGIT_BITS = 16;
  localparam int unsigned DIGITS = WORD_BITS / DIGIT_BITS;
  localparam int unsigned TERMS = DIGITS * (DIGITS + 1) / 2;

  typedef logic [WORD_BITS-1:0] word_t;

  word_t                    x_q;
  word_t                    y_q;
  logic  [2*DIGIT_BITS-1:0] products [TERMS];
  logic  [2*DIGIT_BITS-1:0] partial_q[TERMS];
  word_t                    placed   [TERMS];
  word_t                    pair     [    2];

  // STAGE 1: OPERANDS
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      x_q <= '0;
      y_q <= '0;
    end else begin
      x_q <= op_x;
      y_q <= op_y;
    end
  end

  // STAGE 2: DIGIT PRODUCTS BELOW THE WORD
  for (genvar u = 0; u < DIGITS; u++) begin : g_row
    for (genvar v = 0; v < DIGITS - u; v++) begin : g_digit
      localparam int unsigned TERM = u * DIGITS - u * (u - 1) / 2 + v;

      msl_mmul_digit #(
          .DIGIT_BITS(DIGIT_BITS)
      ) u_digit (
          .op_x   (x_q[u*DIGIT_BITS+:DIGIT_BITS]),
          .op_y   (y_q[v*DIGIT_BITS+:DIGIT_BITS]),
          .product(products[TERM])
      );
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned term = 0; term < TERMS; term++) begin
      if (!rst_n || clear) partial_q[term] <= '0;
      else partial_q[term] <= products[term];
    end
  end

  // STAGE 3: REDUCTION AND CARRY PROPAGATION
  always_comb begin
    int unsigned term;
    term = 0;
    for (int unsigned u = 0; u < DIGITS; u++) begin
      for (int unsigned v = 0; v < DIGITS - u; v++) begin
        placed[term] = word_t'({{WORD_BITS{1'b0}}, partial_q[term]} << (DIGIT_BITS * (u + v)));
        term = term + 1;
      end
    end
  end

  msl_mmul_csa #(
      .WIDTH  (WORD_BITS),
      .INPUTS (TERMS),
      .OUTPUTS(2)
  ) u_tree (
      .in_terms (placed),
      .out_terms(pair)
  );

  msl_mmul_add #(
      .WIDTH(WORD_BITS)
  ) u_add (
      .in_x(pair[0]),
      .in_y(pair[1]),
      .sum (product)
  );

endmodule
