// Register port handshakes and the job-open rules of msl_rot_regs
module msl_rot_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awready,
    input logic        s_axil_wready,
    input logic        s_axil_arready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        irq,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_bresp,
    input logic        busy,
    input logic        window_write,
    input logic        desc_write,
    input logic        job_valid,
    input logic        job_ready,
    input logic        end_valid,
    input logic        ready
);

  quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !irq);

  write_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  read_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  no_window_write_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) window_write |-> !busy);

  no_descriptor_write_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) desc_write |-> !busy);

  job_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> busy && ready);

  job_held :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid);

  end_of_open_job :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> busy);

endmodule

bind msl_rot_regs msl_rot_regs_chk u_msl_rot_regs_chk (
    .window_write(window.req_valid && window.req_ready && window.req_write),
    .desc_write  (write_ok && (access_index < 10'd16)),
    .job_valid   (job.job_valid),
    .job_ready   (job.job_ready),
    .end_valid   (job.end_valid),
    .*
);
