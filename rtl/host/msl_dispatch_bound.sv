// Modulus of an RSA job, kept for the m < N check while m is staged
module msl_dispatch_bound
  import msl_pkg::*;
(
    input logic clk,

    input logic                       wr_valid,
    input logic [          2:0]       wr_row,
    input logic [CTX_BANKS-1:0]       wr_mask,
    input logic [CTX_BANKS-1:0][63:0] wr_data,

    input  logic        rd_valid,
    input  logic [ 5:0] rd_addr,
    output logic [63:0] rd_data
);

  // Held in flops, not a RAM macro, because a slot copy writes a whole row of
  // eight words in one cycle and a staging read writes one word.
  logic [CTX_BANKS-1:0][63:0] rows[8];

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      for (int k = 0; k < CTX_BANKS; k++) begin
        if (wr_mask[k]) rows[wr_row][k] <= wr_data[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) rd_data <= rows[rd_addr[5:3]][rd_addr[2:0]];
  end

endmodule
