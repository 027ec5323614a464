// Write path of the memory master: two client ports onto the AW, W and B channels
module msl_dma_wr
  import msl_pkg::*;
  import msl_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CLIENT REQUESTS
    input  logic         [NUM_PORTS-1:0] req_valid,
    output logic         [NUM_PORTS-1:0] req_ready,
    input  addr_t                        req_addr [NUM_PORTS],
    input  field_bytes_t                 req_bytes[NUM_PORTS],
    input  func_t                        req_func [NUM_PORTS],
    input  axi_id_t                      req_id   [NUM_PORTS],
    input  logic         [NUM_PORTS-1:0] req_raw,

    // CLIENT DATA AND RESPONSES
    input  logic    [NUM_PORTS-1:0] data_valid,
    output logic    [NUM_PORTS-1:0] data_ready,
    input  logic    [         63:0] data      [NUM_PORTS],
    output logic    [NUM_PORTS-1:0] rsp_valid,
    input  logic    [NUM_PORTS-1:0] rsp_ready,
    output axi_id_t                 rsp_id    [NUM_PORTS],
    output logic    [NUM_PORTS-1:0] rsp_err,

    // FUNCTION RESET
    input logic [NUM_FUNCS-1:0] kill_funcs,  // set in service, zero when none
    input logic [NUM_FUNCS-1:0] kill_flr,  // FLR functions of that set
    output logic kill_pending,

    // AXI WRITE
    output logic                        m_axi_awvalid,
    input  logic                        m_axi_awready,
    output axi_id_t                     m_axi_awid,
    output addr_t                       m_axi_awaddr,
    output logic    [              7:0] m_axi_awlen,
    output logic    [              2:0] m_axi_awsize,
    output logic    [              1:0] m_axi_awburst,
    output func_t                       m_axi_awuser,
    output logic                        m_axi_wvalid,
    input  logic                        m_axi_wready,
    output logic    [AXI_DATA_BITS-1:0] m_axi_wdata,
    output logic    [AXI_STRB_BITS-1:0] m_axi_wstrb,
    output logic                        m_axi_wlast,
    input  logic                        m_axi_bvalid,
    output logic                        m_axi_bready,
    input  axi_id_t                     m_axi_bid,
    input  logic    [              1:0] m_axi_bresp
);

  localparam int unsigned OUTSTANDING_BITS = $clog2(AXI_MAX_WRITES + 1);

  typedef struct packed {
    layout_t layout;
    logic    port;
    func_t   func;
    axi_id_t id;
  } split_tag_t;

  typedef struct packed {
    layout_t    layout;
    logic       port;
    func_t      func;
    burst_len_t len;
    logic       first;
  } burst_record_t;

  // ARBITRATION
  logic         [NUM_PORTS-1:0] held;
  addr_t                        held_addr   [NUM_PORTS];
  field_bytes_t                 held_bytes  [NUM_PORTS];
  func_t                        held_func   [NUM_PORTS];
  axi_id_t                      held_id     [NUM_PORTS];
  logic         [NUM_PORTS-1:0] held_raw;
  logic         [NUM_PORTS-1:0] eligible;
  logic                         split_ready;
  logic                         accept;
  logic                         accept_port;
  logic                         accept_keep;

  // A completion write of a reset function is held, and the queue manager
  // withdraws it on an FLR. A result write of a reset function is taken and
  // goes out with zero strobes, because the unloader sends the words of every
  // request it has presented. The reset bus comes straight from flops in the
  // register block.
  assign eligible[PORT_QM] = held[PORT_QM] && !func_hit(kill_funcs, held_func[PORT_QM]);
  assign eligible[PORT_DISPATCH] = held[PORT_DISPATCH];

  msl_dma_req_arb u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req_addr   (req_addr),
      .req_bytes  (req_bytes),
      .req_func   (req_func),
      .req_id     (req_id),
      .req_raw    (req_raw),
      .held       (held),
      .held_addr  (held_addr),
      .held_bytes (held_bytes),
      .held_func  (held_func),
      .held_id    (held_id),
      .held_raw   (held_raw),
      .eligible   (eligible),
      .path_ready (split_ready),
      .accept     (accept),
      .accept_port(accept_port)
  );

  assign accept_keep = accept;

  // BURSTS
  split_tag_t accept_tag;
  logic       split_busy;
  split_tag_t split_tag;
  logic       split_kill;
  logic       burst_valid;
  logic       burst_ready;
  addr_t      burst_addr;
  burst_len_t burst_len;
  logic       burst_first;
  logic       burst_last;

  assign accept_tag = '{
          layout:
          layout_of
          (
              held_addr[accept_port][BEAT_BITS-1:0], held_bytes[accept_port], held_raw[accept_port]
          ),
          port: accept_port,
          func: held_func[accept_port],
          id: held_id[accept_port]
      };

  // Bursts of a reset function that were not yet issued still go out, with
  // zero strobes, so every word a client sends has its burst
  assign split_kill = func_hit(kill_funcs, split_tag.func);

  msl_dma_split #(
      .META_BITS($bits(split_tag_t))
  ) u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept_keep),
      .in_ready (split_ready),
      .in_addr  (held_addr[accept_port]),
      .in_beats (accept_tag.layout.beats),
      .in_tag   (accept_tag),
      .busy     (split_busy),
      .tag      (split_tag),
      .drop     (1'b0),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_addr (burst_addr),
      .out_len  (burst_len),
      .out_first(burst_first),
      .out_last (burst_last)
  );

  // AW CHANNEL
  logic          [        OUTSTANDING_BITS-1:0] outstanding;
  logic          [                 NUM_IDS-1:0] id_full;
  logic                                         burst_done;
  logic                                         aw_load;
  logic                                         aw_pending;
  logic                                         record_valid;
  logic                                         record_ready;
  burst_record_t                                record;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         record_in_ready;
  logic          [$clog2(AXI_MAX_WRITES+1)-1:0] record_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The reset is synchronous, so the flop still holds a burst in the first cycle of rst_n low
  assign m_axi_awvalid = rst_n && aw_pending;

  assign burst_ready = (!aw_pending || m_axi_awready) &&
      (outstanding != OUTSTANDING_BITS'(AXI_MAX_WRITES)) && !id_full[split_tag.id];
  assign aw_load = burst_valid && burst_ready;
  assign m_axi_awsize = 3'(BEAT_BITS);
  assign m_axi_awburst = AXI_BURST_INCR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= 1'b0;
    end else if (aw_load) begin
      aw_pending <= 1'b1;
    end else if (m_axi_awready) begin
      aw_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      m_axi_awid   <= split_tag.id;
      m_axi_awaddr <= burst_addr;
      m_axi_awlen  <= 8'(burst_len - burst_len_t'(1));
      m_axi_awuser <= split_tag.func;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_BITS'(aw_load) - OUTSTANDING_BITS'(burst_done);
    end
  end

  // A burst record waits here until its beats are formed. Records never outnumber the
  // outstanding bursts, so the queue cannot overflow.
  msl_fifo #(
      .DATA_BITS($bits(burst_record_t)),
      .DEPTH    (AXI_MAX_WRITES)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_load),
      .in_ready (record_in_ready),
      .in_data  ({split_tag.layout, split_tag.port, split_tag.func, burst_len, burst_first}),
      .out_valid(record_valid),
      .out_ready(record_ready),
      .out_data (record),
      .count    (record_count)
  );

  // W CHANNEL
  msl_dma_wr_align u_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .burst_valid (record_valid),
      .burst_ready (record_ready),
      .burst_layout(record.layout),
      .burst_port  (record.port),
      .burst_func  (record.func),
      .burst_len   (record.len),
      .burst_first (record.first),
      .data_valid  (data_valid),
      .data_ready  (data_ready),
      .data        (data),
      .kill_funcs  (kill_funcs),
      .kill_flr    (kill_flr),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata (m_axi_wdata),
      .m_axi_wstrb (m_axi_wstrb),
      .m_axi_wlast (m_axi_wlast)
  );

  // B CHANNEL
  logic resp_kill_pending;

  msl_dma_wr_resp u_resp (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (aw_load),
      .push_id     (split_tag.id),
      .push_func   (split_tag.func),
      .push_port   (split_tag.port),
      .push_first  (burst_first),
      .push_last   (burst_last),
      .full        (id_full),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid   (m_axi_bid),
      .m_axi_bresp (m_axi_bresp),
      .burst_done  (burst_done),
      .rsp_valid   (rsp_valid),
      .rsp_ready   (rsp_ready),
      .rsp_id      (rsp_id),
      .rsp_err     (rsp_err),
      .kill_funcs  (kill_funcs),
      .kill_pending(resp_kill_pending)
  );

  assign kill_pending = resp_kill_pending || (split_busy && split_kill);

endmodule
