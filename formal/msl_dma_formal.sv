// Memory master against free clients and an AXI slave that answers every burst in order per ID
module msl_dma_formal
  import msl_pkg::*;
#(
    parameter bit READS = 1'b1,  // the other path stays idle when one is off
    parameter bit WRITES = 1'b1,
    parameter bit STRENGTHEN = 1'b0,  // invariants for the unbounded proofs, off in the bounded runs
    parameter bit RESPONSE = 1'b0,  // no resets, prompt clients and memory, write response bound
    parameter int unsigned MEM_WAIT = 2,  // cycles the memory may wait on each handshake
    parameter int unsigned RESPONSE_BOUND = 40,  // cycles from a write's take to its response
    parameter int unsigned RESPONSE_BYTES = 16,  // largest write of the response run
    parameter int unsigned RESPONSE_WRITES = 3,  // writes taken in the response run
    parameter bit READ_ONCE = 1'b0,  // one read with a prompt memory and client, and its end bound
    parameter int unsigned READ_BOUND = 16  // cycles from the read's take to its last word
) (
    input logic clk,

    // READ CLIENTS, port 0 on ID 0 and port 1 on the other IDs
    input logic         [1:0] rd_req_valid,
    input addr_t              rd_req_addr  [2],
    input field_bytes_t       rd_req_bytes [2],
    input func_t              rd_req_func  [2],
    input axi_id_t            rd_req_id,
    input logic         [1:0] rd_req_raw,
    input logic         [1:0] rd_data_ready,
    input logic               rd_void_valid,
    input axi_id_t            rd_void_id,

    // WRITE CLIENTS
    input logic         [1:0] wr_req_valid,
    input addr_t              wr_req_addr  [2],
    input field_bytes_t       wr_req_bytes [2],
    input func_t              wr_req_func  [2],
    input axi_id_t            wr_req_id,
    input logic         [1:0] wr_req_raw,
    input logic         [1:0] wr_data_valid,
    input logic         [1:0] wr_rsp_ready,

    // RESET BUS
    input logic                 reset_valid,
    input logic [NUM_FUNCS-1:0] reset_funcs,
    input logic [NUM_FUNCS-1:0] reset_flrs,
    input logic                 reset_all,

    // AXI SLAVE
    input logic          ar_ready,
    input logic          r_offer,
    input axi_id_t       r_id,
    input logic    [1:0] r_resp,
    input logic          aw_ready,
    input logic          w_ready,
    input logic          b_offer,
    input axi_id_t       b_id,
    input logic    [1:0] b_resp,

    // PICK OF THE WRITE WHOSE RESPONSE IS TIMED
    input logic watch_pick
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_BITS;
  localparam int unsigned MAX_BYTES = 64;
  localparam int unsigned SLAVE_DEPTH = 4;  // bursts queued per ID in the slave
  localparam int unsigned SLAVE_WRITES = 8;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  msl_dma_rd_if desc_rd ();
  msl_dma_rd_if stage_rd ();
  msl_dma_wr_if cpl_wr ();
  msl_dma_wr_if unload_wr ();
  msl_fnrst_if fnrst ();

  logic                     m_axi_awvalid;
  logic [  AXI_ID_BITS-1:0] m_axi_awid;
  logic [AXI_ADDR_BITS-1:0] m_axi_awaddr;
  logic [              7:0] m_axi_awlen;
  logic [              2:0] m_axi_awsize;
  logic [              1:0] m_axi_awburst;
  logic [AXI_USER_BITS-1:0] m_axi_awuser;
  logic                     m_axi_wvalid;
  logic [AXI_DATA_BITS-1:0] m_axi_wdata;
  logic [AXI_STRB_BITS-1:0] m_axi_wstrb;
  logic                     m_axi_wlast;
  logic                     m_axi_bvalid;
  logic                     m_axi_bready;
  logic                     m_axi_arvalid;
  logic [  AXI_ID_BITS-1:0] m_axi_arid;
  logic [AXI_ADDR_BITS-1:0] m_axi_araddr;
  logic [              7:0] m_axi_arlen;
  logic [              2:0] m_axi_arsize;
  logic [              1:0] m_axi_arburst;
  logic [AXI_USER_BITS-1:0] m_axi_aruser;
  logic                     m_axi_rvalid;
  logic                     m_axi_rready;
  logic                     m_axi_rlast;

  msl_dma u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .desc_rd      (desc_rd),
      .stage_rd     (stage_rd),
      .cpl_wr       (cpl_wr),
      .unload_wr    (unload_wr),
      .fnrst        (fnrst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(aw_ready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awuser (m_axi_awuser),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (w_ready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (b_id),
      .m_axi_bresp  (b_resp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(ar_ready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_aruser (m_axi_aruser),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (r_id),
      .m_axi_rdata  ('0),
      .m_axi_rresp  (r_resp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // RESET BUS

  msl_fnrst_formal u_reset_bus (
      .clk        (clk),
      .rst_n      (rst_n),
      .reset_valid(reset_valid),
      .reset_funcs(reset_funcs),
      .reset_flrs (reset_flrs),
      .reset_all  (reset_all),
      .reset_start(),
      .fnrst      (fnrst)
  );

  function automatic logic reset_hits(input func_t func);
    return reset_valid && reset_funcs[func];
  endfunction

  // CLIENT REQUESTS
  // Data words are zero because no property looks at them. Requests are held until taken.
  // An ID serves one function until it is idle, and after a void or a reset of its function
  // it is not used again until the DMA shows it idle.
  logic         [NUM_IDS-1:0] blocked;
  func_t                      id_func      [NUM_IDS];
  logic         [NUM_IDS-1:0] id_open;
  logic         [        1:0] rd_held;
  logic         [        1:0] wr_held;
  logic         [        1:0] wr_data_held;
  addr_t                      rd_addr_prev [      2];
  addr_t                      wr_addr_prev [      2];
  field_bytes_t               rd_bytes_prev[      2];
  field_bytes_t               wr_bytes_prev[      2];
  func_t                      rd_func_prev [      2];
  func_t                      wr_func_prev [      2];
  logic         [        1:0] rd_raw_prev;
  logic         [        1:0] wr_raw_prev;
  axi_id_t                    rd_id_prev;
  axi_id_t                    wr_id_prev;

  assign desc_rd.req_valid    = rd_req_valid[0];
  assign desc_rd.req_addr     = rd_req_addr[0];
  assign desc_rd.req_bytes    = rd_req_bytes[0];
  assign desc_rd.req_func     = rd_req_func[0];
  assign desc_rd.req_id       = AXI_ID_QM;
  assign desc_rd.req_raw      = rd_req_raw[0];
  assign desc_rd.data_ready   = rd_data_ready[0];
  assign desc_rd.void_valid   = 1'b0;
  assign desc_rd.void_id      = AXI_ID_QM;

  assign stage_rd.req_valid   = rd_req_valid[1];
  assign stage_rd.req_addr    = rd_req_addr[1];
  assign stage_rd.req_bytes   = rd_req_bytes[1];
  assign stage_rd.req_func    = rd_req_func[1];
  assign stage_rd.req_id      = rd_req_id;
  assign stage_rd.req_raw     = rd_req_raw[1];
  assign stage_rd.data_ready  = rd_data_ready[1];
  assign stage_rd.void_valid  = rd_void_valid;
  assign stage_rd.void_id     = rd_void_id;

  assign cpl_wr.req_valid     = wr_req_valid[0];
  assign cpl_wr.req_addr      = wr_req_addr[0];
  assign cpl_wr.req_bytes     = wr_req_bytes[0];
  assign cpl_wr.req_func      = wr_req_func[0];
  assign cpl_wr.req_id        = AXI_ID_QM;
  assign cpl_wr.req_raw       = wr_req_raw[0];
  assign cpl_wr.data_valid    = wr_data_valid[0];
  assign cpl_wr.data          = '0;
  assign cpl_wr.rsp_ready     = wr_rsp_ready[0];

  assign unload_wr.req_valid  = wr_req_valid[1];
  assign unload_wr.req_addr   = wr_req_addr[1];
  assign unload_wr.req_bytes  = wr_req_bytes[1];
  assign unload_wr.req_func   = wr_req_func[1];
  assign unload_wr.req_id     = wr_req_id;
  assign unload_wr.req_raw    = wr_req_raw[1];
  assign unload_wr.data_valid = wr_data_valid[1];
  assign unload_wr.data       = '0;
  assign unload_wr.rsp_ready  = wr_rsp_ready[1];

  logic [1:0] rd_take;
  logic [1:0] wr_take;
  logic [1:0] wr_beat;
  axi_id_t    rd_take_id [2];
  axi_id_t    wr_take_id [2];

  assign rd_take = {
    stage_rd.req_valid && stage_rd.req_ready, desc_rd.req_valid && desc_rd.req_ready
  };
  assign wr_take = {
    unload_wr.req_valid && unload_wr.req_ready, cpl_wr.req_valid && cpl_wr.req_ready
  };
  assign wr_beat = {
    unload_wr.data_valid && unload_wr.data_ready, cpl_wr.data_valid && cpl_wr.data_ready
  };
  assign rd_take_id[0] = AXI_ID_QM;
  assign rd_take_id[1] = rd_req_id;
  assign wr_take_id[0] = AXI_ID_QM;
  assign wr_take_id[1] = wr_req_id;

  always_ff @(posedge clk) begin
    rd_held       <= rst_n ? rd_req_valid & ~rd_take : '0;
    wr_held       <= rst_n ? wr_req_valid & ~wr_take : '0;
    wr_data_held  <= rst_n ? wr_data_valid & ~wr_beat : '0;
    rd_addr_prev  <= rd_req_addr;
    wr_addr_prev  <= wr_req_addr;
    rd_bytes_prev <= rd_req_bytes;
    wr_bytes_prev <= wr_req_bytes;
    rd_func_prev  <= rd_req_func;
    wr_func_prev  <= wr_req_func;
    rd_raw_prev   <= rd_req_raw;
    wr_raw_prev   <= wr_req_raw;
    rd_id_prev    <= rd_req_id;
    wr_id_prev    <= wr_req_id;
  end

  // Words each write client still owes for its accepted requests
  logic [7:0] wr_words_owed[2];

  always_ff @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      if (!rst_n) begin
        wr_words_owed[port] <= '0;
      end else begin
        wr_words_owed[port] <= wr_words_owed[port] +
            (wr_take[port] ? 8'((wr_req_bytes[port] + 10'd7) >> 3) : 8'd0) - 8'(wr_beat[port]);
      end
    end
  end

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      assume (rd_req_bytes[port] != '0 && rd_req_bytes[port] <= field_bytes_t'(MAX_BYTES));
      assume (wr_req_bytes[port] != '0 && wr_req_bytes[port] <= field_bytes_t'(MAX_BYTES));
      assume (rd_req_addr[port][63:16] == '0 && wr_req_addr[port][63:16] == '0);
      if (rd_held[port]) begin
        assume (rd_req_valid[port] && rd_req_addr[port] == rd_addr_prev[port] &&
                rd_req_bytes[port] == rd_bytes_prev[port] && rd_req_func[port] == rd_func_prev[port] &&
                rd_req_raw[port] == rd_raw_prev[port]);
      end
      if (wr_held[port]) begin
        assume (wr_req_valid[port] && wr_req_addr[port] == wr_addr_prev[port] &&
                wr_req_bytes[port] == wr_bytes_prev[port] && wr_req_func[port] == wr_func_prev[port] &&
                wr_req_raw[port] == wr_raw_prev[port]);
      end
      if (wr_data_held[port]) assume (wr_data_valid[port]);
      if (wr_data_valid[port]) assume (wr_words_owed[port] != '0);
    end
    assume (rd_req_id != AXI_ID_QM && wr_req_id != AXI_ID_QM);
    if (!READS) assume (rd_req_valid == '0);
    if (!WRITES) assume (wr_req_valid == '0);
    if (rd_held[1]) assume (rd_req_id == rd_id_prev);
    if (wr_held[1]) assume (wr_req_id == wr_id_prev);
    if (rd_void_valid) assume (rd_void_id != AXI_ID_QM);
    if (rd_void_valid && rd_req_valid[1]) assume (rd_req_id != rd_void_id);
    for (int port = 0; port < 2; port++) begin
      if (rd_req_valid[port]) begin
        assume (!blocked[rd_take_id[port]]);
        if (id_open[rd_take_id[port]]) assume (rd_req_func[port] == id_func[rd_take_id[port]]);
      end
    end
  end

  // READ ANSWERS
  // Open requests per ID, each answered by exactly one last word unless it was voided
  logic    [4:0] rd_open  [NUM_IDS];
  logic    [1:0] word_out;
  logic          word_last[      2];
  axi_id_t       word_id  [      2];

  assign word_out = {
    stage_rd.data_valid && stage_rd.data_ready, desc_rd.data_valid && desc_rd.data_ready
  };
  assign word_last[0] = desc_rd.data_last;
  assign word_last[1] = stage_rd.data_last;
  assign word_id[0] = desc_rd.data_id;
  assign word_id[1] = stage_rd.data_id;

  // A request of a function under reset is taken and dropped at once
  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id
    logic taken;
    logic dropped;
    logic answered;
    logic voided;

    assign taken = (rd_take[0] && rd_take_id[0] == axi_id_t'(id) && !reset_hits(
        rd_req_func[0]
    )) || (rd_take[1] && rd_take_id[1] == axi_id_t'(id) && !reset_hits(
        rd_req_func[1]
    ));
    assign dropped = (rd_take[0] && rd_take_id[0] == axi_id_t'(id) && reset_hits(
        rd_req_func[0]
    )) || (rd_take[1] && rd_take_id[1] == axi_id_t'(id) && reset_hits(
        rd_req_func[1]
    ));
    assign answered = (word_out[0] && word_last[0] && word_id[0] == axi_id_t'(id)) ||
        (word_out[1] && word_last[1] && word_id[1] == axi_id_t'(id));
    assign voided = (rd_void_valid && rd_void_id == axi_id_t'(id)) || (id_open[id] && reset_hits(
        id_func[id]
    ));
    assign id_open[id] = (rd_open[id] != '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_open[id] <= '0;
        blocked[id] <= 1'b0;
      end else begin
        if (voided) rd_open[id] <= 5'(taken);
        else rd_open[id] <= rd_open[id] + 5'(taken) - 5'(answered);
        if ((voided && id_open[id]) || dropped) blocked[id] <= 1'b1;
        else if (!desc_rd.id_busy[id]) blocked[id] <= 1'b0;
      end
      if (taken) id_func[id] <= (id == 0) ? rd_req_func[0] : rd_req_func[1];
    end
  end

  // AXI READ SLAVE
  // Bursts of one ID return in order, different IDs in any order
  logic [3:0] ar_len  [NUM_IDS] [SLAVE_DEPTH];
  logic [1:0] ar_head [NUM_IDS];
  logic [1:0] ar_tail [NUM_IDS];
  logic [2:0] ar_count[NUM_IDS];
  logic [3:0] r_beat  [NUM_IDS];
  logic       ar_take;
  logic       r_take;

  assign ar_take      = m_axi_arvalid && ar_ready;
  assign m_axi_rvalid = r_offer && (ar_count[r_id] != '0);
  assign m_axi_rlast  = (r_beat[r_id] == ar_len[r_id][ar_head[r_id]]);
  assign r_take       = m_axi_rvalid && m_axi_rready;

  always_comb begin
    if (m_axi_arvalid && ar_count[m_axi_arid] == 3'(SLAVE_DEPTH)) assume (!ar_ready);
  end

  always_ff @(posedge clk) begin
    for (int id = 0; id < NUM_IDS; id++) begin
      if (!rst_n) begin
        ar_head[id]  <= '0;
        ar_tail[id]  <= '0;
        ar_count[id] <= '0;
        r_beat[id]   <= '0;
      end else begin
        if (ar_take && m_axi_arid == axi_id_t'(id)) begin
          ar_len[id][ar_tail[id]] <= m_axi_arlen[3:0];
          ar_tail[id] <= ar_tail[id] + 2'd1;
        end
        if (r_take && r_id == axi_id_t'(id)) begin
          r_beat[id] <= m_axi_rlast ? 4'd0 : r_beat[id] + 4'd1;
          if (m_axi_rlast) ar_head[id] <= ar_head[id] + 2'd1;
        end
        ar_count[id] <= ar_count[id] + 3'(ar_take && m_axi_arid == axi_id_t'(id)) -
            3'(r_take && m_axi_rlast && r_id == axi_id_t'(id));
      end
    end
  end

  // ONE READ
  // A lone read of any size, address and order has its last word delivered within the bound.
  if (READ_ONCE) begin : g_read_once
    logic          read_taken;
    logic          read_open;
    axi_id_t       read_id;
    logic    [7:0] read_age;
    logic          read_port;
    logic          take_port;

    assign take_port = rd_take[1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_taken <= 1'b0;
        read_open  <= 1'b0;
      end else if (rd_take != '0) begin
        read_taken <= 1'b1;
        read_open <= 1'b1;
        read_id <= rd_take_id[take_port];
        read_port <= take_port;
        read_age <= 8'd1;
      end else if (read_open) begin
        if (word_out[read_port] && word_last[read_port]) read_open <= 1'b0;
        read_age <= read_age + 8'd1;
      end
    end

    always_comb begin
      assume (!reset_valid && !rd_void_valid && rd_data_ready == 2'b11);
      assume (ar_ready && r_offer && r_id == read_id);
      if (read_taken) assume (rd_req_valid == '0);
      if (rst_n) begin
        read_ends_in_time : assert (!read_open || read_age <= 8'(READ_BOUND));
        read_ends_at_bound :
        cover (read_open && word_out[read_port] && word_last[read_port] &&
                                    read_age == 8'(READ_BOUND));
      end
    end
  end

  // AXI WRITE SLAVE
  // W beats follow the AW order, and a B is owed once a burst's last beat is taken
  axi_id_t       aw_ids      [SLAVE_WRITES];
  logic    [2:0] aw_head;
  logic    [2:0] aw_tail;
  logic    [3:0] aw_count;
  logic    [3:0] b_owed      [     NUM_IDS];
  logic          aw_take;
  logic          w_last_take;
  logic          b_take;

  assign aw_take      = m_axi_awvalid && aw_ready;
  assign w_last_take  = m_axi_wvalid && w_ready && m_axi_wlast;
  assign m_axi_bvalid = b_offer && (b_owed[b_id] != '0);
  assign b_take       = m_axi_bvalid && m_axi_bready;

  always_comb begin
    if (aw_count == 4'(SLAVE_WRITES)) assume (!aw_ready);
    if (aw_count == '0) assume (!w_ready);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_head  <= '0;
      aw_tail  <= '0;
      aw_count <= '0;
      for (int id = 0; id < NUM_IDS; id++) b_owed[id] <= '0;
    end else begin
      if (aw_take) begin
        aw_ids[aw_tail] <= m_axi_awid;
        aw_tail <= aw_tail + 3'd1;
      end
      if (w_last_take) aw_head <= aw_head + 3'd1;
      aw_count <= aw_count + 4'(aw_take) - 4'(w_last_take);
      for (int id = 0; id < NUM_IDS; id++) begin
        b_owed[id] <= b_owed[id] + 4'(w_last_take && aw_ids[aw_head] == axi_id_t'(id)) -
            4'(b_take && b_id == axi_id_t'(id));
      end
    end
  end

  // WRITE ANSWERS
  // The DMA drops the pending response of a result write whose function is being reset, at its
  // last B or from the response register, so a drop closes the request as an answer does.
  logic    [4:0] wr_open     [2][NUM_IDS];
  logic          rsp_dropped;
  axi_id_t       rsp_drop_id;

  always_comb begin
    rsp_dropped = 1'b0;
    rsp_drop_id = u_dma.u_wr.u_resp.b_id;
    if (u_dma.u_wr.u_resp.b_take && u_dma.u_wr.u_resp.head.last &&
        u_dma.u_wr.u_resp.head.port == msl_dma_pkg::PORT_DISPATCH && !u_dma.u_wr.u_resp.answer) begin
      rsp_dropped = 1'b1;
    end else if (u_dma.u_wr.u_resp.rsp_valid[msl_dma_pkg::PORT_DISPATCH] && !unload_wr.rsp_ready &&
                 reset_hits(
            u_dma.u_wr.u_resp.rsp_func[msl_dma_pkg::PORT_DISPATCH]
        )) begin
      rsp_dropped = 1'b1;
      rsp_drop_id = unload_wr.rsp_id;
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_wr_port
    for (genvar id = 0; id < NUM_IDS; id++) begin : g_wr_id
      logic taken;
      logic answered;
      logic closed;

      assign taken = wr_take[port] && (wr_take_id[port] == axi_id_t'(id));
      assign answered = (port == 0) ?
          (cpl_wr.rsp_valid && cpl_wr.rsp_ready && cpl_wr.rsp_id == axi_id_t'(id)) :
          (unload_wr.rsp_valid && unload_wr.rsp_ready && unload_wr.rsp_id == axi_id_t'(id));
      assign closed = answered || (port == 1 && rsp_dropped && rsp_drop_id == axi_id_t'(id));

      always_ff @(posedge clk) begin
        if (!rst_n) wr_open[port][id] <= '0;
        else wr_open[port][id] <= wr_open[port][id] + 5'(taken) - 5'(closed);
      end

      always_comb begin
        if (rst_n && answered) write_answered_once : assert (wr_open[port][id] != '0);
      end
    end
  end

  // WRITE RESPONSE BOUND
  // Any one accepted write may be picked, and the responses of its port and ID are counted until
  // its own, because one ID's responses come in request order.
  if (RESPONSE) begin : g_response
    logic    [3:0] aw_wait;
    logic    [3:0] w_wait;
    logic    [3:0] b_wait;
    logic          b_hold;
    logic    [2:0] b_head;  // oldest burst in aw_ids whose last W beat was taken
    logic    [7:0] owed_total;
    logic          watching;
    logic          watch_port;
    axi_id_t       watch_id;
    logic    [4:0] watch_ahead;  // responses of the same port and ID before the picked one
    logic    [7:0] watch_age;
    logic          watch_answered;
    logic          watch_start;
    logic          start_port;
    logic    [3:0] writes_taken;

    always_comb begin
      owed_total = '0;
      for (int id = 0; id < NUM_IDS; id++) owed_total = owed_total + 8'(b_owed[id]);
    end

    assign start_port = wr_take[1];
    assign watch_start = !watching && watch_pick && (wr_take != '0);
    assign watch_answered = watching && ((watch_port == 1'b0) ?
        (cpl_wr.rsp_valid && cpl_wr.rsp_ready && cpl_wr.rsp_id == watch_id) :
        (unload_wr.rsp_valid && unload_wr.rsp_ready && unload_wr.rsp_id == watch_id));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        aw_wait <= '0;
        w_wait <= '0;
        b_wait <= '0;
        b_hold <= 1'b0;
        b_head <= '0;
        watching <= 1'b0;
        writes_taken <= '0;
      end else begin
        writes_taken <= writes_taken + 4'(wr_take[0]) + 4'(wr_take[1]);
        aw_wait <= (m_axi_awvalid && !aw_ready) ? aw_wait + 4'd1 : 4'd0;
        w_wait <= (m_axi_wvalid && aw_count != '0 && !w_ready) ? w_wait + 4'd1 : 4'd0;
        b_wait <= (owed_total != '0 && !m_axi_bvalid) ? b_wait + 4'd1 : 4'd0;
        b_hold <= m_axi_bvalid && !m_axi_bready;
        if (b_take) b_head <= b_head + 3'd1;
        if (watch_start) begin
          watching <= 1'b1;
          watch_port <= start_port;
          watch_id <= wr_take_id[start_port];
          watch_ahead <= wr_open[start_port][wr_take_id[start_port]];
          watch_age <= 8'd1;
        end else if (watching) begin
          if (watch_answered && watch_ahead == '0) watching <= 1'b0;
          if (watch_answered) watch_ahead <= watch_ahead - 5'd1;
          watch_age <= watch_age + 8'd1;
        end
      end
    end

    // Clients and memory
    always_comb begin
      assume (!reset_valid);
      assume (wr_rsp_ready == 2'b11);
      for (int port = 0; port < 2; port++) begin
        if (wr_words_owed[port] != '0) assume (wr_data_valid[port]);
        assume (wr_req_bytes[port] <= field_bytes_t'(RESPONSE_BYTES));
      end
      if (writes_taken == 4'(RESPONSE_WRITES)) assume (wr_req_valid == '0);
      if (m_axi_awvalid && aw_wait >= 4'(MEM_WAIT)) assume (aw_ready);
      if (m_axi_wvalid && aw_count != '0 && w_wait >= 4'(MEM_WAIT)) assume (w_ready);
      if (b_offer) assume (b_id == aw_ids[b_head]);
      if (b_hold || (owed_total != '0 && b_wait >= 4'(MEM_WAIT))) assume (b_offer);
    end

    always_comb begin
      if (rst_n) begin
        write_answered_in_time : assert (!watching || watch_age <= 8'(RESPONSE_BOUND));
        write_answered_at_bound :
        cover (watch_answered && watch_ahead == '0 && watch_age == 8'(RESPONSE_BOUND));
      end
    end
  end

  // OUTSTANDING BURSTS
  logic [5:0] reads_open;
  logic [5:0] writes_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= '0;
      writes_open <= '0;
    end else begin
      reads_open  <= reads_open + 6'(ar_take) - 6'(r_take && m_axi_rlast);
      writes_open <= writes_open + 6'(aw_take) - 6'(b_take);
    end
  end

  // PROPERTIES
  for (genvar id = 0; id < NUM_IDS; id++) begin : g_check
    logic out_last;
    logic out_any;

    assign out_any = (word_out[0] && word_id[0] == axi_id_t'(id)) ||
        (word_out[1] && word_id[1] == axi_id_t'(id));
    assign out_last = (word_out[0] && word_last[0] && word_id[0] == axi_id_t'(id)) ||
        (word_out[1] && word_last[1] && word_id[1] == axi_id_t'(id));

    always_comb begin
      if (rst_n) begin
        if (out_last) read_answered_once : assert (rd_open[id] != '0);
        if (out_any) voided_id_silent : assert (!blocked[id] && rd_open[id] != '0);
        if (!desc_rd.id_busy[id] && !blocked[id])
          read_answered : assert (rd_open[id] == '0 || g_id[id].taken);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      reads_bounded : assert (reads_open <= 6'(AXI_MAX_READS));
      writes_bounded : assert (writes_open <= 6'(AXI_MAX_WRITES));
      if (word_out[0]) read_port_of_id : assert (word_id[0] == AXI_ID_QM);
      if (word_out[1]) read_port_of_id_stage : assert (word_id[1] != AXI_ID_QM);
    end
  end

  // INVARIANTS
  // Each ties the harness's view of the traffic to the DMA's own counters and queues, so that
  // induction starts from states the DMA can reach. They are asserted and proved like the rest.
  if (STRENGTHEN) begin : g_invariants
    if (WRITES) begin : g_write
      localparam int unsigned WR_PTR_BITS = $clog2(msl_dma_pkg::WR_ID_DEPTH);

      // Sums are wide enough that no state of their terms wraps them
      logic [7:0] aw_queued[NUM_IDS];  // AW taken, last W beat not yet taken
      logic [7:0] wr_bursts[NUM_IDS];  // bursts of an ID from AW load to B take
      logic [7:0] wr_requests[2][NUM_IDS];  // requests of a port and ID awaiting their response
      logic [7:0] wr_in_flight;
      logic [7:0] wr_unformed;
      logic [7:0] owed_total;

      always_comb begin
        owed_total   = '0;
        wr_in_flight = '0;
        for (int id = 0; id < NUM_IDS; id++) begin
          aw_queued[id] = '0;
          for (int slot = 0; slot < SLAVE_WRITES; slot++) begin
            if (4'(slot) < aw_count && aw_ids[3'(aw_head+3'(slot))] == axi_id_t'(id)) begin
              aw_queued[id] = aw_queued[id] + 8'd1;
            end
          end
          wr_bursts[id] = 8'(u_dma.u_wr.aw_pending && m_axi_awid == axi_id_t'(id)) + aw_queued[id] +
            8'(b_owed[id]) +
            8'(u_dma.u_wr.u_resp.b_valid && u_dma.u_wr.u_resp.b_id == axi_id_t'(id));
          owed_total = owed_total + 8'(b_owed[id]);
          wr_in_flight = wr_in_flight + 8'(u_dma.u_wr.u_resp.count[id]);
          for (int port = 0; port < 2; port++) begin
            wr_requests[port][id] = 8'(u_dma.u_wr.split_busy && u_dma.u_wr.split_tag.port == 1'(port) &&
                                     u_dma.u_wr.split_tag.id == axi_id_t'(id)) +
              8'(u_dma.u_wr.u_resp.rsp_valid[port] && u_dma.u_wr.u_resp.rsp_id[port] == axi_id_t'(id));
            for (int slot = 0; slot < msl_dma_pkg::WR_ID_DEPTH; slot++) begin
              if (u_dma.u_wr.u_resp.occupied[id][slot] && u_dma.u_wr.u_resp.entries[id][slot].last &&
                u_dma.u_wr.u_resp.entries[id][slot].port == 1'(port)) begin
                wr_requests[port][id] = wr_requests[port][id] + 8'd1;
              end
            end
          end
        end
        wr_unformed = 8'(u_dma.u_wr.u_bursts.count) + 8'(u_dma.u_wr.u_align.record_valid) +
          8'(u_dma.u_wr.u_align.formed_valid && u_dma.u_wr.u_align.formed_last) +
          8'(u_dma.u_wr.u_align.w_pending && m_axi_wlast);
      end

      for (genvar port = 0; port < 2; port++) begin : g_wr_port_invariant
        always_comb begin
          if (rst_n) begin
            wr_held_copy : assert (wr_held[port] == u_dma.u_wr.held[port]);
            if (wr_held[port]) begin
              wr_copy_fields :
              assert (u_dma.u_wr.held_addr[port] == wr_addr_prev[port] &&
                                     u_dma.u_wr.held_bytes[port] == wr_bytes_prev[port] &&
                                     u_dma.u_wr.held_func[port] == wr_func_prev[port] &&
                                     u_dma.u_wr.held_raw[port] == wr_raw_prev[port]);
            end
          end
        end

        for (genvar id = 0; id < NUM_IDS; id++) begin : g_id
          always_comb begin
            if (rst_n) wr_open_requests : assert (8'(wr_open[port][id]) == wr_requests[port][id]);
          end
        end
      end

      for (genvar id = 0; id < NUM_IDS; id++) begin : g_wr_id_invariant
        always_comb begin
          if (rst_n) begin
            wr_id_queue :
            assert (u_dma.u_wr.u_resp.count[id] <= 3'(msl_dma_pkg::WR_ID_DEPTH) &&
                                u_dma.u_wr.u_resp.wr_ptr[id] == u_dma.u_wr.u_resp.rd_ptr[id] +
                                WR_PTR_BITS'(u_dma.u_wr.u_resp.count[id]));
            wr_id_bursts : assert (8'(u_dma.u_wr.u_resp.count[id]) == wr_bursts[id]);
          end
        end

        for (genvar slot = 0; slot < msl_dma_pkg::WR_ID_DEPTH; slot++) begin : g_slot
          logic [WR_PTR_BITS-1:0] distance;  // from the head of the queue

          assign distance = WR_PTR_BITS'(slot) - u_dma.u_wr.u_resp.rd_ptr[id];

          always_comb begin
            if (rst_n) begin
              wr_id_occupied :
              assert (u_dma.u_wr.u_resp.occupied[id][slot] ==
                                     (3'(distance) < u_dma.u_wr.u_resp.count[id]));
              if (u_dma.u_wr.u_resp.occupied[id][slot]) begin
                wr_entry_port_of_id :
                assert (u_dma.u_wr.u_resp.entries[id][slot].port == (id != 0));
              end
            end
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          if (wr_held[0]) wr_copy_id_qm : assert (u_dma.u_wr.held_id[0] == AXI_ID_QM);
          if (wr_held[1]) wr_copy_id : assert (u_dma.u_wr.held_id[1] == wr_id_prev);
          if (u_dma.u_wr.split_busy) begin
            wr_split_port_of_id :
            assert (u_dma.u_wr.split_tag.port == (u_dma.u_wr.split_tag.id != 0));
          end
          wr_outstanding_sum : assert (8'(u_dma.u_wr.outstanding) == wr_in_flight);
          wr_outstanding_max : assert (u_dma.u_wr.outstanding <= 4'(AXI_MAX_WRITES));
          wr_slave_queue :
          assert (aw_count <= 4'(SLAVE_WRITES) && aw_tail == aw_head + 3'(aw_count));
          writes_open_sum : assert (8'(writes_open) == 8'(aw_count) + owed_total);
          wr_unformed_bursts : assert (8'(u_dma.u_wr.aw_pending) + 8'(aw_count) == wr_unformed);
          wr_record_queue :
          assert (u_dma.u_wr.u_bursts.count <= 4'(AXI_MAX_WRITES) &&
                                  u_dma.u_wr.u_bursts.wr_ptr ==
                                  u_dma.u_wr.u_bursts.rd_ptr + 3'(u_dma.u_wr.u_bursts.count));
          if (u_dma.u_wr.u_resp.rsp_valid[0]) wr_rsp_id_qm : assert (cpl_wr.rsp_id == AXI_ID_QM);
          if (u_dma.u_wr.u_resp.rsp_valid[1]) wr_rsp_id : assert (unload_wr.rsp_id != AXI_ID_QM);
        end
      end
    end

    if (READS) begin : g_read
      // READ PATH
      // Beats still owed by the memory equal the beats the DMA still expects, an accepted request
      // has exactly one last word (so it is either queued or its last word is on its way), and
      // every word and queue entry of an ID follows the harness's view of that ID.
      localparam int unsigned RD_PTR_BITS = $clog2(msl_dma_pkg::RD_ID_DEPTH);
      localparam int unsigned OUT_DEPTH = 4;

      logic [7:0] beats_owed[NUM_IDS];  // by the memory, as the slave and the AR path hold them
      logic [7:0] beats_wanted[NUM_IDS];  // by the DMA's per-ID request queues
      logic [7:0] slave_beats[NUM_IDS];  // counted at AR and R takes
      logic [7:0] track_beats[NUM_IDS];  // counted at request pushes and beat takes
      logic [7:0] slave_queued[NUM_IDS];  // summed over the slave's bursts
      logic [7:0] lasts_out[NUM_IDS];  // last words formed and not yet delivered or dropped
      logic [7:0] ar_total;
      logic youngest_last[NUM_IDS];  // the youngest word of the ID on its way is a last word
      logic words_out[NUM_IDS];  // some word of the ID is on its way

      logic [7:0] out_lasts[2][NUM_IDS];
      logic out_words[2][NUM_IDS];
      logic out_youngest_last[2][NUM_IDS];

      for (genvar port = 0; port < 2; port++) begin : g_out_view
        always_comb begin
          for (int id = 0; id < NUM_IDS; id++) begin
            out_lasts[port][id] = '0;
            out_words[port][id] = 1'b0;
            out_youngest_last[port][id] = 1'b0;
            for (int slot = 0; slot < OUT_DEPTH; slot++) begin
              logic [1:0] place;
              place = 2'(u_dma.u_rd.g_out[port].u_out.rd_ptr + 2'(slot));
              if (3'(slot) < u_dma.u_rd.g_out[port].u_out.count &&
                u_dma.u_rd.g_out[port].u_out.words[place].id == axi_id_t'(id)) begin
                out_lasts[port][id] = out_lasts[port][id] +
                  8'(u_dma.u_rd.g_out[port].u_out.words[place].last);
                out_words[port][id] = 1'b1;
                out_youngest_last[port][id] = u_dma.u_rd.g_out[port].u_out.words[place].last;
              end
            end
          end
        end
      end

      // The harness also counts beats at the handshakes. Each queue sum is compared with a counter
      // that moves by one term a cycle, which keeps the induction step of the read path small.
      always_ff @(posedge clk) begin
        for (int id = 0; id < NUM_IDS; id++) begin
          if (!rst_n) begin
            slave_beats[id] <= '0;
            track_beats[id] <= '0;
          end else begin
            slave_beats[id] <= slave_beats[id] +
              ((ar_take && m_axi_arid == axi_id_t'(id)) ? 8'(m_axi_arlen[3:0]) + 8'd1 : 8'd0) -
              8'(r_take && r_id == axi_id_t'(id));
            track_beats[id] <= track_beats[id] +
              ((u_dma.u_rd.accept_keep && u_dma.u_rd.held_id[u_dma.u_rd.accept_port] == axi_id_t'(id)) ?
               8'(u_dma.u_rd.accept_layout.beats) : 8'd0) -
              8'(u_dma.u_rd.u_align.beat_take && u_dma.u_rd.u_align.beat_ids[id]);
          end
        end
      end

      always_comb begin
        ar_total = '0;
        for (int id = 0; id < NUM_IDS; id++) begin
          ar_total = ar_total + 8'(ar_count[id]);
          beats_owed[id] = 8'(u_dma.u_rd.u_align.beat_valid && u_dma.u_rd.u_align.beat_id == axi_id_t'(id));
          if (u_dma.u_rd.ar_pending && m_axi_arid == axi_id_t'(id)) begin
            beats_owed[id] = beats_owed[id] + 8'(m_axi_arlen) + 8'd1;
          end
          if (u_dma.u_rd.split_busy && u_dma.u_rd.split_tag.id == axi_id_t'(id)) begin
            beats_owed[id] = beats_owed[id] + 8'(u_dma.u_rd.u_split.beats_left);
          end
          beats_owed[id]   = beats_owed[id] + slave_beats[id];
          slave_queued[id] = '0;
          for (int slot = 0; slot < SLAVE_DEPTH; slot++) begin
            logic [1:0] distance;
            distance = 2'(slot) - ar_head[id];
            if (3'(distance) < ar_count[id]) begin
              slave_queued[id] = slave_queued[id] + 8'(ar_len[id][slot]) + 8'd1;
            end
          end
          beats_wanted[id] = '0;
          for (int slot = 0; slot < msl_dma_pkg::RD_ID_DEPTH; slot++) begin
            logic [RD_PTR_BITS-1:0] distance;
            distance = RD_PTR_BITS'(slot) - u_dma.u_rd.u_track.rd_ptr[id];
            if (3'(distance) < u_dma.u_rd.u_track.count[id]) begin
              beats_wanted[id] = beats_wanted[id] + 8'(u_dma.u_rd.u_track.entries[id][slot].layout.beats);
            end
          end
          beats_wanted[id] = beats_wanted[id] - 8'(u_dma.u_rd.u_align.beat_index[id]);

          // Oldest to youngest: output buffer, pair, beat record
          lasts_out[id] = '0;
          words_out[id] = 1'b0;
          youngest_last[id] = 1'b0;
          for (int port = 0; port < 2; port++) begin
            lasts_out[id] = lasts_out[id] + out_lasts[port][id];
            if (out_words[port][id]) begin
              words_out[id] = 1'b1;
              youngest_last[id] = out_youngest_last[port][id];
            end
          end
          if (u_dma.u_rd.u_align.pair_valid && u_dma.u_rd.u_align.pair.id == axi_id_t'(id) &&
            u_dma.u_rd.u_align.pending != '0) begin
            lasts_out[id] = lasts_out[id] +
              8'((u_dma.u_rd.u_align.pending & u_dma.u_rd.u_align.pair.last) != '0);
            words_out[id] = 1'b1;
            youngest_last[id] = u_dma.u_rd.u_align.pending[1] ? u_dma.u_rd.u_align.pair.last[1] :
              u_dma.u_rd.u_align.pair.last[0];
          end
          if (u_dma.u_rd.u_align.beat_record_valid &&
            u_dma.u_rd.u_align.beat_record.id == axi_id_t'(id)) begin
            lasts_out[id] = lasts_out[id] + 8'((u_dma.u_rd.u_align.beat_record.emit &
                                              u_dma.u_rd.u_align.beat_record.last) != '0);
            words_out[id] = 1'b1;
            youngest_last[id] = u_dma.u_rd.u_align.beat_record.emit[1] ?
              u_dma.u_rd.u_align.beat_record.last[1] : u_dma.u_rd.u_align.beat_record.last[0];
          end
        end
      end

      for (genvar port = 0; port < 2; port++) begin : g_rd_port_invariant
        always_comb begin
          if (rst_n) begin
            rd_held_copy : assert (rd_held[port] == u_dma.u_rd.held[port]);
            if (rd_held[port]) begin
              rd_copy_fields :
              assert (u_dma.u_rd.held_addr[port] == rd_addr_prev[port] &&
                    u_dma.u_rd.held_bytes[port] == rd_bytes_prev[port] &&
                    u_dma.u_rd.held_func[port] == rd_func_prev[port] &&
                    u_dma.u_rd.held_raw[port] == rd_raw_prev[port]);
            end
            rd_out_queue :
            assert (u_dma.u_rd.g_out[port].u_out.count <= 3'(OUT_DEPTH) &&
                  u_dma.u_rd.g_out[port].u_out.wr_ptr ==
                  u_dma.u_rd.g_out[port].u_out.rd_ptr + 2'(u_dma.u_rd.g_out[port].u_out.count));
          end
        end

        for (genvar slot = 0; slot < OUT_DEPTH; slot++) begin : g_slot
          logic    [1:0] distance;
          logic          held;
          axi_id_t       id;

          assign distance = 2'(slot) - u_dma.u_rd.g_out[port].u_out.rd_ptr;
          assign held = 3'(distance) < u_dma.u_rd.g_out[port].u_out.count;
          assign id = u_dma.u_rd.g_out[port].u_out.words[slot].id;

          always_comb begin
            if (rst_n && held) begin
              rd_out_port_of_id : assert ((id != AXI_ID_QM) == (port != 0));
              rd_out_func : assert (u_dma.u_rd.g_out[port].u_out.words[slot].func == id_func[id]);
              rd_out_dropped : assert (u_dma.u_rd.g_out[port].u_out.dropped[slot] == blocked[id]);
            end
          end
        end
      end

      for (genvar id = 0; id < NUM_IDS; id++) begin : g_rd_id_invariant
        always_comb begin
          if (rst_n) begin
            rd_slave_queue :
            assert (ar_count[id] <= 3'(SLAVE_DEPTH) && ar_tail[id] == ar_head[id] + 2'(ar_count[id]));
            rd_slave_beat :
            assert ((ar_count[id] == '0) ? (r_beat[id] == '0) :
                                  (r_beat[id] <= ar_len[id][ar_head[id]]));
            rd_id_queue :
            assert (u_dma.u_rd.u_track.count[id] <= 3'(msl_dma_pkg::RD_ID_DEPTH) &&
                  u_dma.u_rd.u_track.wr_ptr[id] ==
                  u_dma.u_rd.u_track.rd_ptr[id] + RD_PTR_BITS'(u_dma.u_rd.u_track.count[id]));
            rd_beat_index :
            assert ((u_dma.u_rd.u_track.count[id] == '0) ? (u_dma.u_rd.u_align.beat_index[id] == '0) :
                  (u_dma.u_rd.u_align.beat_index[id] < u_dma.u_rd.u_track.entries[id][
                   u_dma.u_rd.u_track.rd_ptr[id]].layout.beats));
            rd_slave_beats : assert (slave_beats[id] == slave_queued[id] - 8'(r_beat[id]));
            rd_track_beats : assert (track_beats[id] == beats_wanted[id]);
            rd_beats : assert (beats_owed[id] == track_beats[id]);
            rd_lasts :
            assert (8'(u_dma.u_rd.u_track.open_reqs[id]) ==
                  8'(u_dma.u_rd.u_track.count[id]) + lasts_out[id]);
            if (u_dma.u_rd.u_track.count[id] == '0 && words_out[id])
              rd_youngest_last : assert (youngest_last[id]);
            if (blocked[id])
              rd_blocked_open :
              assert (rd_open[id] == '0);
              else rd_open_reqs : assert (rd_open[id] == u_dma.u_rd.u_track.open_reqs[id]);
          end
        end

        for (genvar slot = 0; slot < msl_dma_pkg::RD_ID_DEPTH; slot++) begin : g_slot
          logic [RD_PTR_BITS-1:0] distance;
          msl_dma_pkg::layout_t layout;

          assign distance = RD_PTR_BITS'(slot) - u_dma.u_rd.u_track.rd_ptr[id];
          assign layout   = u_dma.u_rd.u_track.entries[id][slot].layout;

          always_comb begin
            if (rst_n && 3'(distance) < u_dma.u_rd.u_track.count[id]) begin
              rd_entry_port_of_id : assert (u_dma.u_rd.u_track.entries[id][slot].port == (id != 0));
              rd_entry_func : assert (u_dma.u_rd.u_track.entries[id][slot].func == id_func[id]);
              rd_entry_voided : assert (u_dma.u_rd.u_track.voided[id][slot] == blocked[id]);
              rd_entry_layout :
              assert (layout.beats != '0 && layout.beats <= 6'd33 && layout.words != '0 &&
                    layout.words <= 7'd64 && layout.skip <= 2'd2 &&
                    (7'(layout.skip) + layout.words - 7'd1) >> 1 == 7'(layout.beats) - 7'd1);
            end
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          if (rd_held[0]) rd_copy_id_qm : assert (u_dma.u_rd.held_id[0] == AXI_ID_QM);
          if (rd_held[1]) rd_copy_id : assert (u_dma.u_rd.held_id[1] == rd_id_prev);
          rd_outstanding_sum :
          assert (8'(u_dma.u_rd.outstanding) == 8'(u_dma.u_rd.ar_pending) + ar_total);
          rd_outstanding_max : assert (u_dma.u_rd.outstanding <= 5'(AXI_MAX_READS));
          reads_open_sum : assert (8'(reads_open) == ar_total);
          if (u_dma.u_rd.ar_pending) rd_ar_len : assert (m_axi_arlen <= 8'd15);
          if (u_dma.u_rd.split_busy) rd_split_left : assert (u_dma.u_rd.u_split.beats_left != '0);
          if (u_dma.u_rd.u_align.beat_valid) begin
            rd_beat_queued : assert (u_dma.u_rd.u_track.count[u_dma.u_rd.u_align.beat_id] != '0);
            rd_beat_ids :
            assert (u_dma.u_rd.u_align.beat_ids == NUM_IDS'(1) << u_dma.u_rd.u_align.beat_id);
          end
          if (!u_dma.u_rd.u_align.pair_valid)
            rd_pending_idle : assert (u_dma.u_rd.u_align.pending == '0);
          if (u_dma.u_rd.u_align.beat_record_valid) begin
            rd_record_lasts :
            assert (u_dma.u_rd.u_align.beat_record.emit != '0 &&
                  (u_dma.u_rd.u_align.beat_record.last & ~u_dma.u_rd.u_align.beat_record.emit) == '0 &&
                  !(u_dma.u_rd.u_align.beat_record.last[0] && u_dma.u_rd.u_align.beat_record.emit[1]));
            rd_record_port_of_id :
            assert (u_dma.u_rd.u_align.beat_record.port == (u_dma.u_rd.u_align.beat_record.id != 0));
            rd_record_func :
            assert (u_dma.u_rd.u_align.beat_record.func == id_func[u_dma.u_rd.u_align.beat_record.id]);
            rd_record_drop :
            assert (u_dma.u_rd.u_align.beat_record.drop == blocked[u_dma.u_rd.u_align.beat_record.id]);
          end
          if (u_dma.u_rd.u_align.pair_valid && u_dma.u_rd.u_align.pending != '0) begin
            rd_pair_lasts :
            assert (!(u_dma.u_rd.u_align.pair.last[0] && u_dma.u_rd.u_align.pending[1]) &&
                  !(u_dma.u_rd.u_align.pair.last[1] && !u_dma.u_rd.u_align.pending[1]));
            rd_pair_port_of_id :
            assert (u_dma.u_rd.u_align.pair.port == (u_dma.u_rd.u_align.pair.id != 0));
            rd_pair_func :
            assert (u_dma.u_rd.u_align.pair.func == id_func[u_dma.u_rd.u_align.pair.id]);
            rd_pair_drop :
            assert (u_dma.u_rd.u_align.pair.drop == blocked[u_dma.u_rd.u_align.pair.id]);
          end
        end
      end

      // The raw reads that formal-dma-read-once shows never ending are left out here
      always_comb begin
        for (int port = 0; port < 2; port++) begin
          if (rd_req_raw[port])
            assume (rd_req_addr[port][2:0] == '0 || rd_req_bytes[port][2:0] == '0);
        end
      end
    end

    // An idle path holds nothing
    always_comb begin
      if (rst_n && !READS) begin
        rd_idle :
        assert (rd_held == '0 && u_dma.u_rd.held == '0 && !u_dma.u_rd.split_busy &&
                          !u_dma.u_rd.ar_pending && u_dma.u_rd.outstanding == '0 &&
                          !u_dma.u_rd.u_align.beat_valid && !u_dma.u_rd.u_align.beat_record_valid &&
                          !u_dma.u_rd.u_align.pair_valid && u_dma.u_rd.g_out[0].u_out.count == '0 &&
                          u_dma.u_rd.g_out[1].u_out.count == '0 && reads_open == '0 && blocked == '0);
      end
      if (rst_n && !WRITES) begin
        wr_idle :
        assert (wr_held == '0 && u_dma.u_wr.held == '0 && !u_dma.u_wr.split_busy &&
                          !u_dma.u_wr.aw_pending && u_dma.u_wr.outstanding == '0 &&
                          u_dma.u_wr.u_bursts.count == '0 && !u_dma.u_wr.u_align.record_valid &&
                          !u_dma.u_wr.u_align.formed_valid && !u_dma.u_wr.u_align.w_pending &&
                          !u_dma.u_wr.u_resp.b_valid && u_dma.u_wr.u_resp.rsp_valid == '0 &&
                          aw_count == '0 && writes_open == '0);
      end
    end

    for (genvar id = 0; id < NUM_IDS; id++) begin : g_idle_id
      always_comb begin
        if (rst_n && !READS) begin
          rd_idle_id :
          assert (u_dma.u_rd.u_track.count[id] == '0 &&
                               u_dma.u_rd.u_track.open_reqs[id] == '0 && rd_open[id] == '0 &&
                               ar_count[id] == '0);
        end
        if (rst_n && !WRITES) begin
          wr_idle_id :
          assert (u_dma.u_wr.u_resp.count[id] == '0 && b_owed[id] == '0 &&
                               wr_open[0][id] == '0 && wr_open[1][id] == '0);
        end
      end
    end
  end

endmodule
