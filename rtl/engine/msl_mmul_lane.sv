// Three-stage word multiplier with a carry-save product
module msl_mmul_lane #(
    parameter int unsigned WORD_BITS = 64
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic [  WORD_BITS-1:0] op_x,
    input  logic [  WORD_BITS-1:0] op_y,
    output logic [2*WORD_BITS-1:0] prod_sum,
    output logic [2*WORD_BITS-1:0] prod_carry
);

  localparam int unsigned DIGIT_BITS = 16;
  localparam int unsigned DIGITS = WORD_BITS / DIGIT_BITS;
  localparam int unsigned PARTIALS = DIGITS * DIGITS;
  localparam int unsigned MID_TERMS = 4;
  localparam int unsigned PROD_BITS = 2 * WORD_BITS;

  logic [2*DIGIT_BITS-1:0] products   [ PARTIALS];
  logic [2*DIGIT_BITS-1:0] partial_q  [ PARTIALS];
  logic [   PROD_BITS-1:0] placed     [ PARTIALS];
  logic [   PROD_BITS-1:0] mid_terms  [MID_TERMS];
  logic [   PROD_BITS-1:0] mid_q      [MID_TERMS];
  logic [   PROD_BITS-1:0] final_terms[        2];

  // STAGE 1: DIGIT PRODUCTS
  for (genvar u = 0; u < DIGITS; u++) begin : g_row
    for (genvar v = 0; v < DIGITS; v++) begin : g_digit
      msl_mmul_digit #(
          .DIGIT_BITS(DIGIT_BITS)
      ) u_digit (
          .op_x   (op_x[u*DIGIT_BITS+:DIGIT_BITS]),
          .op_y   (op_y[v*DIGIT_BITS+:DIGIT_BITS]),
          .product(products[u*DIGITS+v])
      );
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned term = 0; term < PARTIALS; term++) begin
      if (!rst_n || clear) partial_q[term] <= '0;
      else partial_q[term] <= products[term];
    end
  end

  // STAGE 2: FIRST REDUCTION
  always_comb begin
    for (int unsigned u = 0; u < DIGITS; u++) begin
      for (int unsigned v = 0; v < DIGITS; v++) begin
        placed[u*DIGITS+v] = PROD_BITS'(partial_q[u*DIGITS+v]) << (DIGIT_BITS * (u + v));
      end
    end
  end

  msl_mmul_csa #(
      .WIDTH  (PROD_BITS),
      .INPUTS (PARTIALS),
      .OUTPUTS(MID_TERMS)
  ) u_mid_tree (
      .in_terms (placed),
      .out_terms(mid_terms)
  );

  always_ff @(posedge clk) begin
    for (int unsigned term = 0; term < MID_TERMS; term++) begin
      if (!rst_n || clear) begin
        mid_q[term] <= '0;
      end else begin
        mid_q[term] <= mid_terms[term];
      end
    end
  end

  // STAGE 3: CARRY-SAVE PAIR
  msl_mmul_csa #(
      .WIDTH  (PROD_BITS),
      .INPUTS (MID_TERMS),
      .OUTPUTS(2)
  ) u_final_tree (
      .in_terms (mid_q),
      .out_terms(final_terms)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      prod_sum   <= '0;
      prod_carry <= '0;
    end else begin
      prod_sum   <= final_terms[0];
      prod_carry <= final_terms[1];
    end
  end

endmodule
