// Word multiplier between the lane operand registers and the accumulate stage, for timing on its own
module msl_mmul_lane_syn #(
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

  logic [WORD_BITS-1:0] op_x_q;
  logic [WORD_BITS-1:0] op_y_q;

  // LANE OPERAND REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      op_x_q <= '0;
      op_y_q <= '0;
    end else begin
      op_x_q <= op_x;
      op_y_q <= op_y;
    end
  end

  msl_mmul_lane #(
      .WORD_BITS(WORD_BITS)
  ) u_lane (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .op_x      (op_x_q),
      .op_y      (op_y_q),
      .prod_sum  (prod_sum),
      .prod_carry(prod_carry)
  );

endmodule
