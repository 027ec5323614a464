// Port checks for msl_ram_1r1w
module msl_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 128
) (
    input logic                     clk,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr
);

  // A read and a write of one address in the same cycle are legal: the read
  // returns the word held before the write, in the macro and in the model.

  read_address_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr));

  write_address_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr));

  // The wrapper has no reset, so the first edge samples the enables at their power-up
  // values. The range checks start one edge later, once the owner's reset has cleared them.
  logic armed = 1'b0;

  always_ff @(posedge clk) armed <= 1'b1;

  read_address_in_range :
  assert property (@(posedge clk) armed && rd_en |-> (32'(rd_addr) < DEPTH));

  write_address_in_range :
  assert property (@(posedge clk) armed && wr_en |-> (32'(wr_addr) < DEPTH));

endmodule

bind msl_ram_1r1w msl_ram_1r1w_chk #(.DEPTH(DEPTH)) u_msl_ram_1r1w_chk (.*);
