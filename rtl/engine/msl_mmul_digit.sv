// Product of two digits from rows of partial products, a carry-save tree and a prefix add
module msl_mmul_digit #(
    parameter int unsigned DIGIT_BITS = 16
) (
    input  logic [  DIGIT_BITS-1:0] op_x,
    input  logic [  DIGIT_BITS-1:0] op_y,
    output logic [2*DIGIT_BITS-1:0] product
);

  localparam int unsigned WIDTH = 2 * DIGIT_BITS;

  typedef logic [WIDTH-1:0] row_t;

  row_t rows[DIGIT_BITS];
  row_t pair[         2];

  // PARTIAL PRODUCT ROWS
  always_comb begin
    for (int unsigned row = 0; row < DIGIT_BITS; row++) begin
      rows[row] = {{DIGIT_BITS{1'b0}}, op_x & {DIGIT_BITS{op_y[row]}}} << row;
    end
  end

  msl_mmul_csa #(
      .WIDTH  (WIDTH),
      .INPUTS (DIGIT_BITS),
      .OUTPUTS(2)
  ) u_tree (
      .in_terms (rows),
      .out_terms(pair)
  );

  msl_mmul_add #(
      .WIDTH(WIDTH)
  ) u_add (
      .in_x(pair[0]),
      .in_y(pair[1]),
      .sum (product)
  );

endmodule
