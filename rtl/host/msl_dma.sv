// AXI4 memory master for descriptor, completion, operand and result transfers
module msl_dma
  import msl_pkg::*;
  import msl_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CLIENTS
    msl_dma_rd_if.dma desc_rd,
    msl_dma_rd_if.dma stage_rd,
    msl_dma_wr_if.dma cpl_wr,
    msl_dma_wr_if.dma unload_wr,
    msl_fnrst_if.sink fnrst,

    // AXI4 MASTER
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
    input  logic                     m_axi_rlast
);

  // READ CLIENTS, port 0 is the queue manager
  logic         [NUM_PORTS-1:0] rd_req_valid;
  logic         [NUM_PORTS-1:0] rd_req_ready;
  addr_t                        rd_req_addr   [NUM_PORTS];
  field_bytes_t                 rd_req_bytes  [NUM_PORTS];
  func_t                        rd_req_func   [NUM_PORTS];
  axi_id_t                      rd_req_id     [NUM_PORTS];
  logic         [NUM_PORTS-1:0] rd_req_raw;
  logic         [NUM_PORTS-1:0] rd_data_valid;
  logic         [NUM_PORTS-1:0] rd_data_ready;
  logic         [         63:0] rd_data       [NUM_PORTS];
  axi_id_t                      rd_data_id    [NUM_PORTS];
  logic         [NUM_PORTS-1:0] rd_data_last;
  logic         [NUM_PORTS-1:0] rd_data_err;
  logic         [NUM_PORTS-1:0] rd_void_valid;
  axi_id_t                      rd_void_id    [NUM_PORTS];
  logic         [  NUM_IDS-1:0] id_busy;

  assign rd_req_valid = {stage_rd.req_valid, desc_rd.req_valid};
  assign rd_req_addr = '{desc_rd.req_addr, stage_rd.req_addr};
  assign rd_req_bytes = '{desc_rd.req_bytes, stage_rd.req_bytes};
  assign rd_req_func = '{desc_rd.req_func, stage_rd.req_func};
  assign rd_req_id = '{desc_rd.req_id, stage_rd.req_id};
  assign rd_req_raw = {stage_rd.req_raw, desc_rd.req_raw};
  assign rd_data_ready = {stage_rd.data_ready, desc_rd.data_ready};
  assign rd_void_valid = {stage_rd.void_valid, desc_rd.void_valid};
  assign rd_void_id = '{desc_rd.void_id, stage_rd.void_id};

  assign desc_rd.req_ready = rd_req_ready[PORT_QM];
  assign desc_rd.data_valid = rd_data_valid[PORT_QM];
  assign desc_rd.data = rd_data[PORT_QM];
  assign desc_rd.data_id = rd_data_id[PORT_QM];
  assign desc_rd.data_last = rd_data_last[PORT_QM];
  assign desc_rd.data_err = rd_data_err[PORT_QM];
  assign desc_rd.id_busy = id_busy;

  assign stage_rd.req_ready = rd_req_ready[PORT_DISPATCH];
  assign stage_rd.data_valid = rd_data_valid[PORT_DISPATCH];
  assign stage_rd.data = rd_data[PORT_DISPATCH];
  assign stage_rd.data_id = rd_data_id[PORT_DISPATCH];
  assign stage_rd.data_last = rd_data_last[PORT_DISPATCH];
  assign stage_rd.data_err = rd_data_err[PORT_DISPATCH];
  assign stage_rd.id_busy = id_busy;

  // WRITE CLIENTS, port 0 is the completion writer
  logic         [NUM_PORTS-1:0] wr_req_valid;
  logic         [NUM_PORTS-1:0] wr_req_ready;
  addr_t                        wr_req_addr   [NUM_PORTS];
  field_bytes_t                 wr_req_bytes  [NUM_PORTS];
  func_t                        wr_req_func   [NUM_PORTS];
  axi_id_t                      wr_req_id     [NUM_PORTS];
  logic         [NUM_PORTS-1:0] wr_req_raw;
  logic         [NUM_PORTS-1:0] wr_data_valid;
  logic         [NUM_PORTS-1:0] wr_data_ready;
  logic         [         63:0] wr_data       [NUM_PORTS];
  logic         [NUM_PORTS-1:0] wr_rsp_valid;
  logic         [NUM_PORTS-1:0] wr_rsp_ready;
  axi_id_t                      wr_rsp_id     [NUM_PORTS];
  logic         [NUM_PORTS-1:0] wr_rsp_err;

  assign wr_req_valid = {unload_wr.req_valid, cpl_wr.req_valid};
  assign wr_req_addr = '{cpl_wr.req_addr, unload_wr.req_addr};
  assign wr_req_bytes = '{cpl_wr.req_bytes, unload_wr.req_bytes};
  assign wr_req_func = '{cpl_wr.req_func, unload_wr.req_func};
  assign wr_req_id = '{cpl_wr.req_id, unload_wr.req_id};
  assign wr_req_raw = {unload_wr.req_raw, cpl_wr.req_raw};
  assign wr_data_valid = {unload_wr.data_valid, cpl_wr.data_valid};
  assign wr_data = '{cpl_wr.data, unload_wr.data};
  assign wr_rsp_ready = {unload_wr.rsp_ready, cpl_wr.rsp_ready};

  assign cpl_wr.req_ready = wr_req_ready[PORT_QM];
  assign cpl_wr.data_ready = wr_data_ready[PORT_QM];
  assign cpl_wr.rsp_valid = wr_rsp_valid[PORT_QM];
  assign cpl_wr.rsp_id = wr_rsp_id[PORT_QM];
  assign cpl_wr.rsp_err = wr_rsp_err[PORT_QM];

  assign unload_wr.req_ready = wr_req_ready[PORT_DISPATCH];
  assign unload_wr.data_ready = wr_data_ready[PORT_DISPATCH];
  assign unload_wr.rsp_valid = wr_rsp_valid[PORT_DISPATCH];
  assign unload_wr.rsp_id = wr_rsp_id[PORT_DISPATCH];
  assign unload_wr.rsp_err = wr_rsp_err[PORT_DISPATCH];

  // PATHS
  logic [NUM_FUNCS-1:0] kill_funcs;
  logic [NUM_FUNCS-1:0] kill_flr;
  logic                 rd_kill_pending;
  logic                 wr_kill_pending;
  logic                 unused_fnrst;

  // PF FLR sets every bit of funcs and flr, and only the set's functions matter here
  assign kill_funcs   = fnrst.valid ? fnrst.funcs : '0;
  assign kill_flr     = fnrst.valid ? fnrst.flr : '0;
  assign unused_fnrst = fnrst.all;

  msl_dma_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (rd_req_valid),
      .req_ready    (rd_req_ready),
      .req_addr     (rd_req_addr),
      .req_bytes    (rd_req_bytes),
      .req_func     (rd_req_func),
      .req_id       (rd_req_id),
      .req_raw      (rd_req_raw),
      .data_valid   (rd_data_valid),
      .data_ready   (rd_data_ready),
      .data         (rd_data),
      .data_id      (rd_data_id),
      .data_last    (rd_data_last),
      .data_err     (rd_data_err),
      .void_valid   (rd_void_valid),
      .void_id      (rd_void_id),
      .id_busy      (id_busy),
      .kill_funcs   (kill_funcs),
      .kill_pending (rd_kill_pending),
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

  msl_dma_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (wr_req_valid),
      .req_ready    (wr_req_ready),
      .req_addr     (wr_req_addr),
      .req_bytes    (wr_req_bytes),
      .req_func     (wr_req_func),
      .req_id       (wr_req_id),
      .req_raw      (wr_req_raw),
      .data_valid   (wr_data_valid),
      .data_ready   (wr_data_ready),
      .data         (wr_data),
      .rsp_valid    (wr_rsp_valid),
      .rsp_ready    (wr_rsp_ready),
      .rsp_id       (wr_rsp_id),
      .rsp_err      (wr_rsp_err),
      .kill_funcs   (kill_funcs),
      .kill_flr     (kill_flr),
      .kill_pending (wr_kill_pending),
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
      .m_axi_bresp  (m_axi_bresp)
  );

  // FUNCTION RESET ACK
  // One pulse per set, once no burst of its functions is left to issue or awaiting B
  logic acked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fnrst.ack <= 1'b0;
      acked <= 1'b0;
    end else begin
      fnrst.ack <= fnrst.valid && !acked && !rd_kill_pending && !wr_kill_pending;
      if (!fnrst.valid) begin
        acked <= 1'b0;
      end else if (!rd_kill_pending && !wr_kill_pending) begin
        acked <= 1'b1;
      end
    end
  end

endmodule
