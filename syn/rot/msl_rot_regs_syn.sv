// Register front end with the fuse loader and stager that drive its ready and status inputs
module msl_rot_regs_syn
  import msl_pkg::*;
  import msl_rot_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTER SLAVE, AXI4-LITE
    input  logic                          s_axil_awvalid,
    output logic                          s_axil_awready,
    input  logic [ROT_AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input  logic                          s_axil_wvalid,
    output logic                          s_axil_wready,
    input  logic [    AXIL_DATA_BITS-1:0] s_axil_wdata,
    input  logic [                   3:0] s_axil_wstrb,
    output logic                          s_axil_bvalid,
    input  logic                          s_axil_bready,
    output logic [                   1:0] s_axil_bresp,
    input  logic                          s_axil_arvalid,
    output logic                          s_axil_arready,
    input  logic [ROT_AXIL_ADDR_BITS-1:0] s_axil_araddr,
    output logic                          s_axil_rvalid,
    input  logic                          s_axil_rready,
    output logic [    AXIL_DATA_BITS-1:0] s_axil_rdata,
    output logic [                   1:0] s_axil_rresp,

    // FUSE PORT
    output logic                      fuse_req_valid,
    input  logic                      fuse_req_ready,
    output logic [FUSE_ADDR_BITS-1:0] fuse_req_addr,
    input  logic                      fuse_rsp_valid,
    input  logic [              63:0] fuse_rsp_data,
    input  logic                      fuse_rsp_err,

    output logic irq,
    input  logic tamper,
    input  logic scrub_done,

    // SLOTS
    input logic      [NUM_SLOTS-1:0] slot_valid,
    input key_type_t                 slot_type [NUM_SLOTS],

    // STAGING READS AND WINDOW
    msl_dma_rd_if.dma      stage_rd,
    msl_rot_word_if.client window_stage,
    msl_rot_word_if.client window_bus,

    // JOB SOURCES
    msl_job_if.qm load_job,
    msl_job_if.qm bus_job
);

  logic         loading;
  logic         ready;
  load_result_e load_result[NUM_SLOTS];
  status_e      load_status[NUM_SLOTS];

  // FUSE LOADER AND STAGER
  msl_rot_fuse_syn u_fuse (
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
      .stage_rd      (stage_rd),
      .window_stage  (window_stage),
      .load_job      (load_job),
      .loading       (loading),
      .ready         (ready),
      .load_result   (load_result),
      .load_status   (load_status)
  );

  // REGISTERS
  msl_rot_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .tamper        (tamper),
      .ready         (ready),
      .loading       (loading),
      .slot_valid    (slot_valid),
      .slot_type     (slot_type),
      .load_result   (load_result),
      .load_status   (load_status),
      .window        (window_bus),
      .job           (bus_job),
      .irq           (irq)
  );

endmodule
