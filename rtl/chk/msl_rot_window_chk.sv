// Arbitration of msl_rot_window
module msl_rot_window_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] grant,
    input logic [2:0] want,
    input logic [2:0] rsp_to
);

  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  grant_only_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~want) == '0);

  one_response :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_to));

endmodule

bind msl_rot_window msl_rot_window_chk u_msl_rot_window_chk (.*);
