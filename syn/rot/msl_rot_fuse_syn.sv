// Fuse loader with the stager behind it, so the fuse port is timed between their flops
module msl_rot_fuse_syn
  import msl_pkg::*;
  import msl_rot_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tamper,
    input logic scrub_done,

    // FUSE PORT
    output logic                      fuse_req_valid,
    input  logic                      fuse_req_ready,
    output logic [FUSE_ADDR_BITS-1:0] fuse_req_addr,
    input  logic                      fuse_rsp_valid,
    input  logic [              63:0] fuse_rsp_data,
    input  logic                      fuse_rsp_err,

    // STAGING READS AND WINDOW
    msl_dma_rd_if.dma      stage_rd,
    msl_rot_word_if.client window_stage,

    // KEY_LOAD JOBS
    msl_job_if.qm load_job,

    // STATUS
    output logic         loading,
    output logic         ready,
    output load_result_e load_result[NUM_SLOTS],
    output status_e      load_status[NUM_SLOTS]
);

  msl_rot_word_if #(.ADDR_BITS(FUSE_ADDR_BITS)) stage_fuse ();

  // FUSE LOADER
  msl_rot_fuse u_fuse (
      .clk           (clk),
      .rst_n         (rst_n),
      .tamper        (tamper),
      .scrub_done    (scrub_done),
      .fuse_req_valid(fuse_req_valid),
      .fuse_req_ready(fuse_req_ready),
      .fuse_req_addr (fuse_req_addr),
      .fuse_rsp_valid(fuse_rsp_valid),
      .fuse_rsp_data (fuse_rsp_data),
      .fuse_rsp_err  (fuse_rsp_err),
      .stage_fuse    (stage_fuse),
      .job           (load_job),
      .loading       (loading),
      .done          (ready),
      .result        (load_result),
      .load_status   (load_status)
  );

  // STAGER
  msl_rot_stage_rd u_stage_rd (
      .clk      (clk),
      .rst_n    (rst_n),
      .fuse_open(loading),
      .rd       (stage_rd),
      .window   (window_stage),
      .fuse     (stage_fuse)
  );

endmodule
