// Handshakes and occupancy of msl_entropy
module msl_entropy_chk #(
    parameter int unsigned DEPTH = 32
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       entropy_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [               63:0] out_data,
    input logic                       tamper,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !entropy_ready);

  ready_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !entropy_ready);

  occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  output_held :
  assert property (@(posedge clk) disable iff (!rst_n || tamper)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule

bind msl_entropy msl_entropy_chk #(
    .DEPTH(DEPTH)
) u_msl_entropy_chk (
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_data (out.data),
    .*
);
