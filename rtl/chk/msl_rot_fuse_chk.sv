// Fuse port and loader rules of msl_rot_fuse
module msl_rot_fuse_chk
  import msl_rot_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       fuse_req_valid,
    input logic       fuse_req_ready,
    input fuse_addr_t fuse_req_addr,
    input logic       outstanding,
    input logic       loading,
    input logic       job_valid,
    input logic       job_ready,
    input logic       tamper
);

  fuse_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !fuse_req_valid);

  fuse_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fuse_req_valid && !fuse_req_ready |=> fuse_req_valid && $stable(
      fuse_req_addr
  ));

  fuse_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding |-> !fuse_req_valid);

  no_load_after_loading :
  assert property (@(posedge clk) disable iff (!rst_n) !loading |-> !job_valid && !fuse_req_valid);

  // A job not taken when tamper rises is withdrawn
  load_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready && !tamper |=> job_valid);

  no_load_job_after_tamper :
  assert property (@(posedge clk) disable iff (!rst_n) $past(tamper) |-> !job_valid);

  loading_ends_once :
  assert property (@(posedge clk) disable iff (!rst_n) !loading |=> !loading);

endmodule

bind msl_rot_fuse msl_rot_fuse_chk u_msl_rot_fuse_chk (
    .job_valid(job.job_valid),
    .job_ready(job.job_ready),
    .*
);
