// Read path of the memory master: two client ports onto the AR and R channels
module msl_dma_rd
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

    // CLIENT DATA
    output logic    [NUM_PORTS-1:0] data_valid,
    input  logic    [NUM_PORTS-1:0] data_ready,
    output logic    [         63:0] data      [NUM_PORTS],
    output axi_id_t                 data_id   [NUM_PORTS],
    output logic    [NUM_PORTS-1:0] data_last,
    output logic    [NUM_PORTS-1:0] data_err,
    input  logic    [NUM_PORTS-1:0] void_valid,
    input  axi_id_t                 void_id   [NUM_PORTS],
    output logic    [  NUM_IDS-1:0] id_busy,

    // FUNCTION RESET
    input logic [NUM_FUNCS-1:0] kill_funcs,  // set in service, zero when none
    output logic kill_pending,  // a request of the set is still being issued

    // AXI READ
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    output axi_id_t                     m_axi_arid,
    output addr_t                       m_axi_araddr,
    output logic    [              7:0] m_axi_arlen,
    output logic    [              2:0] m_axi_arsize,
    output logic    [              1:0] m_axi_arburst,
    output func_t                       m_axi_aruser,
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready,
    input  axi_id_t                     m_axi_rid,
    input  logic    [AXI_DATA_BITS-1:0] m_axi_rdata,
    input  logic    [              1:0] m_axi_rresp,
    input  logic                        m_axi_rlast
);

  localparam int unsigned OUTSTANDING_BITS = $clog2(AXI_MAX_READS + 1);

  typedef struct packed {
    func_t   func;
    axi_id_t id;
  } split_tag_t;

  // ARBITRATION
  logic         [NUM_PORTS-1:0] held;
  addr_t                        held_addr   [NUM_PORTS];
  field_bytes_t                 held_bytes  [NUM_PORTS];
  func_t                        held_func   [NUM_PORTS];
  axi_id_t                      held_id     [NUM_PORTS];
  logic         [NUM_PORTS-1:0] held_raw;
  logic         [NUM_PORTS-1:0] eligible;
  logic         [NUM_PORTS-1:0] discard;
  logic         [  NUM_IDS-1:0] id_full;
  logic                         split_ready;
  logic                         accept;
  logic                         accept_port;
  logic                         accept_keep;

  // A request of a function in reset is taken and dropped, even while its ID
  // is full. The reset bus comes straight from flops in the register block.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      discard[port]  = func_hit(kill_funcs, held_func[port]);
      eligible[port] = held[port] && (discard[port] || !id_full[held_id[port]]);
    end
  end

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

  assign accept_keep = accept && !discard[accept_port];

  // REQUEST QUEUES
  layout_t                 accept_layout;
  logic    [  NUM_IDS-1:0] look_ids;
  logic                    head_valid;
  layout_t                 head_layout;
  logic                    head_port;
  func_t                   head_func;
  logic                    head_void;
  logic                    pop;
  logic    [NUM_PORTS-1:0] done_valid;
  axi_id_t                 done_id       [NUM_PORTS];

  assign accept_layout = layout_of(
      held_addr[accept_port][BEAT_BITS-1:0], held_bytes[accept_port], held_raw[accept_port]
  );

  msl_dma_rd_track u_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (accept_keep),
      .push_id    (held_id[accept_port]),
      .push_layout(accept_layout),
      .push_port  (accept_port),
      .push_func  (held_func[accept_port]),
      .full       (id_full),
      .look_ids   (look_ids),
      .head_valid (head_valid),
      .head_layout(head_layout),
      .head_port  (head_port),
      .head_func  (head_func),
      .head_void  (head_void),
      .pop        (pop),
      .void_valid (void_valid),
      .void_id    (void_id),
      .kill_funcs (kill_funcs),
      .done_valid (done_valid),
      .done_id    (done_id),
      .id_busy    (id_busy)
  );

  // BURSTS
  logic       split_busy;
  split_tag_t split_tag;
  logic       burst_valid;
  logic       burst_ready;
  addr_t      burst_addr;
  burst_len_t burst_len;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       burst_first;
  logic       burst_last;
  /* verilator lint_on UNUSEDSIGNAL */

  msl_dma_split #(
      .META_BITS($bits(split_tag_t))
  ) u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept_keep),
      .in_ready (split_ready),
      .in_addr  (held_addr[accept_port]),
      .in_beats (accept_layout.beats),
      .in_tag   ({held_func[accept_port], held_id[accept_port]}),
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


  // AR CHANNEL
  logic [OUTSTANDING_BITS-1:0] outstanding;
  logic                        burst_done;
  logic                        ar_load;
  logic                        ar_pending;

  // The reset is synchronous, so the flop still holds a burst in the first cycle of rst_n low.
  // Gating the output keeps the interconnect from taking it then.
  assign m_axi_arvalid = rst_n && ar_pending;

  assign burst_ready = (!ar_pending || m_axi_arready) &&
      (outstanding != OUTSTANDING_BITS'(AXI_MAX_READS));
  assign ar_load = burst_valid && burst_ready;
  assign m_axi_arsize = 3'(BEAT_BITS);
  assign m_axi_arburst = AXI_BURST_INCR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_pending <= 1'b0;
    end else if (ar_load) begin
      ar_pending <= 1'b1;
    end else if (m_axi_arready) begin
      ar_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      m_axi_arid   <= split_tag.id;
      m_axi_araddr <= burst_addr;
      m_axi_arlen  <= 8'(burst_len - burst_len_t'(1));
      m_axi_aruser <= split_tag.func;
    end
  end

  // A burst counts from its AR load until its last beat is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_BITS'(ar_load) - OUTSTANDING_BITS'(burst_done);
    end
  end

  // Voided reads are still issued so the beat counts of their ID stay exact. The reset
  // waits until the last of them has left the AR channel, so no read of the set follows.
  assign kill_pending = (split_busy && func_hit(
      kill_funcs, split_tag.func
  )) || (ar_pending && func_hit(
      kill_funcs, m_axi_aruser
  ));

  // DATA
  logic    [NUM_PORTS-1:0] word_valid;
  logic    [NUM_PORTS-1:0] word_ready;
  logic    [         63:0] word_data;
  axi_id_t                 word_id;
  func_t                   word_func;
  logic                    word_last;
  logic                    word_err;
  logic                    word_drop;

  msl_dma_rd_align u_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid   (m_axi_rid),
      .m_axi_rdata (m_axi_rdata),
      .m_axi_rresp (m_axi_rresp),
      .m_axi_rlast (m_axi_rlast),
      .burst_done  (burst_done),
      .look_ids    (look_ids),
      .head_valid  (head_valid),
      .head_layout (head_layout),
      .head_port   (head_port),
      .head_func   (head_func),
      .head_void   (head_void),
      .pop         (pop),
      .void_valid  (void_valid),
      .void_id     (void_id),
      .kill_funcs  (kill_funcs),
      .out_valid   (word_valid),
      .out_ready   (word_ready),
      .out_data    (word_data),
      .out_id      (word_id),
      .out_func    (word_func),
      .out_last    (word_last),
      .out_err     (word_err),
      .out_drop    (word_drop)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_out
    msl_dma_rd_out u_out (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (word_valid[port]),
        .in_ready  (word_ready[port]),
        .in_data   (word_data),
        .in_id     (word_id),
        .in_func   (word_func),
        .in_last   (word_last),
        .in_err    (word_err),
        .in_drop   (word_drop),
        .void_valid(void_valid),
        .void_id   (void_id),
        .kill_funcs(kill_funcs),
        .data_valid(data_valid[port]),
        .data_ready(data_ready[port]),
        .data      (data[port]),
        .data_id   (data_id[port]),
        .data_last (data_last[port]),
        .data_err  (data_err[port]),
        .done_valid(done_valid[port]),
        .done_id   (done_id[port])
    );
  end

endmodule
