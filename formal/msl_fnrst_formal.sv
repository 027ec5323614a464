// Free function reset requests that keep the protocol of the reset bus
module msl_fnrst_formal
  import msl_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               reset_valid,
    input  logic               [NUM_FUNCS-1:0] reset_funcs,
    input  logic               [NUM_FUNCS-1:0] reset_flrs,
    input  logic                               reset_all,
    output logic                               reset_start,  // first cycle of a request
           msl_fnrst_if.source                 fnrst
);

  logic                 reset_valid_prev;
  logic                 reset_acked;
  logic [NUM_FUNCS-1:0] reset_funcs_prev;
  logic [NUM_FUNCS-1:0] reset_flrs_prev;
  logic                 reset_all_prev;

  always_ff @(posedge clk) begin
    reset_valid_prev <= rst_n && reset_valid;
    reset_funcs_prev <= reset_funcs;
    reset_flrs_prev  <= reset_flrs;
    reset_all_prev   <= reset_all;
    if (!rst_n || !reset_valid) reset_acked <= 1'b0;
    else if (fnrst.ack) reset_acked <= 1'b1;
  end

  assign fnrst.valid = reset_valid;
  assign fnrst.funcs = reset_funcs;
  assign fnrst.flr   = reset_flrs;
  assign fnrst.all   = reset_all;
  assign reset_start = reset_valid && !reset_valid_prev;

  // HELD UNTIL ACKED, STABLE FIELDS
  always_comb begin
    if (!rst_n) assume (!reset_valid);
    if (reset_valid_prev && !reset_acked) assume (reset_valid);
    if (reset_valid_prev && reset_valid) begin
      assume (reset_funcs == reset_funcs_prev);
      assume (reset_flrs == reset_flrs_prev);
      assume (reset_all == reset_all_prev);
    end
    if (reset_all) assume ((reset_funcs == '1) && (reset_flrs == '1));
    assume ((reset_flrs & ~reset_funcs) == '0);
  end

endmodule
