// Address range and known-control checks for msl_ram_1p
module msl_ram_1p_chk #(
    parameter int unsigned DEPTH = 384
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  enable_known :
  assert property (@(posedge clk) !$isunknown(en));

  write_enable_known :
  assert property (@(posedge clk) en |-> !$isunknown(we) && !$isunknown(addr));

  // The wrapper has no reset, so the first edge samples the enable and address at
  // their power-up values. The range is therefore checked from the second edge
  // on, after the owner's reset has cleared them.
  address_in_range :
  assert property (@(posedge clk) 1'b1 |=> (en |-> (32'(addr) < DEPTH)));

endmodule

bind msl_ram_1p msl_ram_1p_chk #(
    .DEPTH(DEPTH)
) u_msl_ram_1p_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
