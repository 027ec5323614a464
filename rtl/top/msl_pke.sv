// Public-key offload block, DPU build
module msl_pke
  import msl_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = MAX_ENGINES
) (
    input logic clk,
    input logic rst_n,

    // REGISTER SLAVE, AXI4-LITE
    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input  logic [               2:0] s_axil_awprot,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    input  logic [AXIL_DATA_BITS-1:0] s_axil_wdata,
    input  logic [               3:0] s_axil_wstrb,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    output logic [               1:0] s_axil_bresp,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_araddr,
    input  logic [               2:0] s_axil_arprot,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,
    output logic [AXIL_DATA_BITS-1:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp,

    // MEMORY MASTER, AXI4
    output logic                     m_axi_awvalid,
    input  logic                     m_axi_awready,
    output logic [  AXI_ID_BITS-1:0] m_axi_awid,
    output logic [AXI_ADDR_BITS-1:0] m_axi_awaddr,
    output logic [              7:0] m_axi_awlen,
    output logic [              2:0] m_axi_awsize,
    output logic [              1:0] m_axi_awburst,
    output logic [AXI_USER_BITS-1:0] m_axi_awuser,
    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,
    output logic [AXI_DATA_BITS-1:0] m_axi_wdata,
    output logic [AXI_STRB_BITS-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast,
    input  logic                     m_axi_bvalid,
    output logic                     m_axi_bready,
    input  logic [  AXI_ID_BITS-1:0] m_axi_bid,
    input  logic [              1:0] m_axi_bresp,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    output logic [  AXI_ID_BITS-1:0] m_axi_arid,
    output logic [AXI_ADDR_BITS-1:0] m_axi_araddr,
    output logic [              7:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic [AXI_USER_BITS-1:0] m_axi_aruser,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,
    input  logic [  AXI_ID_BITS-1:0] m_axi_rid,
    input  logic [AXI_DATA_BITS-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,

    // ENDPOINT
    input  logic [NUM_FUNCS-1:0] flr_req,
    output logic [NUM_FUNCS-1:0] flr_done,
    input  logic [NUM_FUNCS-1:0] func_enable,

    // INTERRUPT REQUESTS
    output logic                  irq_valid,
    input  logic                  irq_ready,
    output logic [QUEUE_BITS-1:0] irq_queue,
    output logic [ FUNC_BITS-1:0] irq_func,

    // ENTROPY
    input  logic        entropy_valid,
    output logic        entropy_ready,
    input  logic [63:0] entropy_data,

    input logic tamper
);

  // INTERFACES
  msl_qcfg_if qcfg ();
  msl_fnrst_if fnrst_qm ();
  msl_fnrst_if fnrst_dma ();
  msl_fnrst_if fnrst_dispatch ();
  msl_fnrst_if fnrst_key ();
  msl_dma_rd_if desc_rd ();
  msl_dma_rd_if stage_rd ();
  msl_dma_wr_if cpl_wr ();
  msl_dma_wr_if unload_wr ();
  msl_job_if job ();
  msl_key_if key ();
  msl_stream_if #(.DATA_BITS(64)) entropy_stream ();
  msl_eng_if #(.WORD_BITS(64)) eng[NUM_ENGINES] ();

  // KEY COMMANDS AND SCRUB
  logic  key_cmd_valid;
  logic  key_cmd_all;
  slot_t key_cmd_slot;
  logic  key_busy;
  logic  key_scrub_done;
  logic  ctx_scrub_done;
  logic  scrub_done;

  assign scrub_done = key_scrub_done && ctx_scrub_done;

  // REGISTERS
  msl_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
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
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .flr_req       (flr_req),
      .flr_done      (flr_done),
      .func_enable   (func_enable),
      .tamper        (tamper),
      .scrub_done    (scrub_done),
      .qcfg          (qcfg),
      .fnrst_qm      (fnrst_qm),
      .fnrst_dma     (fnrst_dma),
      .fnrst_dispatch(fnrst_dispatch),
      .fnrst_key     (fnrst_key),
      .key_cmd_valid (key_cmd_valid),
      .key_cmd_all   (key_cmd_all),
      .key_cmd_slot  (key_cmd_slot),
      .key_busy      (key_busy),
      .slot_valid    (key.slot_valid),
      .slot_loading  (key.slot_loading),
      .slot_type     (key.slot_type),
      .slot_gen      (key.slot_gen)
  );

  // QUEUE MANAGER
  msl_qm u_qm (
      .clk       (clk),
      .rst_n     (rst_n),
      .scrub_done(scrub_done),
      .qcfg      (qcfg),
      .fnrst     (fnrst_qm),
      .desc_rd   (desc_rd),
      .cpl_wr    (cpl_wr),
      .job       (job),
      .irq_valid (irq_valid),
      .irq_ready (irq_ready),
      .irq_queue (irq_queue),
      .irq_func  (irq_func)
  );

  // MEMORY MASTER
  msl_dma u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .desc_rd      (desc_rd),
      .stage_rd     (stage_rd),
      .cpl_wr       (cpl_wr),
      .unload_wr    (unload_wr),
      .fnrst        (fnrst_dma),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awuser (m_axi_awuser),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_aruser (m_axi_aruser),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // ENTROPY BUFFER
  msl_entropy u_entropy (
      .clk          (clk),
      .rst_n        (rst_n),
      .entropy_valid(entropy_valid),
      .entropy_ready(entropy_ready),
      .entropy_data (entropy_data),
      .out          (entropy_stream),
      .tamper       (tamper)
  );

  // KEY STORE
  msl_keystore u_keystore (
      .clk          (clk),
      .rst_n        (rst_n),
      .tamper       (tamper),
      .key          (key),
      .fnrst        (fnrst_key),
      .key_cmd_valid(key_cmd_valid),
      .key_cmd_all  (key_cmd_all),
      .key_cmd_slot (key_cmd_slot),
      .key_busy     (key_busy),
      .scrub_done   (key_scrub_done)
  );

  // DISPATCHER
  msl_dispatch #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .tamper        (tamper),
      .scrub_done    (scrub_done),
      .ctx_scrub_done(ctx_scrub_done),
      .job           (job),
      .stage_rd      (stage_rd),
      .unload_wr     (unload_wr),
      .key           (key),
      .entropy       (entropy_stream),
      .eng           (eng),
      .fnrst         (fnrst_dispatch)
  );

  // ENGINES
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    msl_engine #(
        .WORD_BITS(64),
        .LANES    (8)
    ) u_engine (
        .clk  (clk),
        .rst_n(rst_n),
        .eng  (eng[e])
    );
  end

endmodule
