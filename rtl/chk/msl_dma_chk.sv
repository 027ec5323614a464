// AXI4 master rules and function reset handshake of msl_dma
module msl_dma_chk
  import msl_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     m_axi_awvalid,
    input logic                     m_axi_awready,
    input logic [  AXI_ID_BITS-1:0] m_axi_awid,
    input logic [AXI_ADDR_BITS-1:0] m_axi_awaddr,
    input logic [              7:0] m_axi_awlen,
    input logic [              2:0] m_axi_awsize,
    input logic [              1:0] m_axi_awburst,
    input logic [AXI_USER_BITS-1:0] m_axi_awuser,
    input logic                     m_axi_wvalid,
    input logic                     m_axi_wready,
    input logic [AXI_DATA_BITS-1:0] m_axi_wdata,
    input logic [AXI_STRB_BITS-1:0] m_axi_wstrb,
    input logic                     m_axi_wlast,
    input logic                     m_axi_bvalid,
    input logic                     m_axi_bready,
    input logic [  AXI_ID_BITS-1:0] m_axi_bid,
    input logic [              1:0] m_axi_bresp,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [  AXI_ID_BITS-1:0] m_axi_arid,
    input logic [AXI_ADDR_BITS-1:0] m_axi_araddr,
    input logic [              7:0] m_axi_arlen,
    input logic [              2:0] m_axi_arsize,
    input logic [              1:0] m_axi_arburst,
    input logic [AXI_USER_BITS-1:0] m_axi_aruser,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready,
    input logic                     m_axi_rlast,
    input logic [  AXI_ID_BITS-1:0] m_axi_rid,
    input logic [              1:0] m_axi_rresp,
    input logic                     fnrst_valid,
    input logic [    NUM_FUNCS-1:0] fnrst_funcs,
    input logic                     fnrst_ack,

    // CLIENT PORTS, 0 for the queue manager and 1 for the dispatcher
    input logic [            1:0] rd_take,
    input logic [AXI_ID_BITS-1:0] rd_take_id   [2],
    input logic [  FUNC_BITS-1:0] rd_take_func [2],
    input logic [            1:0] rd_word,
    input logic [            1:0] rd_word_last,
    input logic [AXI_ID_BITS-1:0] rd_word_id   [2],
    input logic [            1:0] rd_word_err,
    input logic [            1:0] rd_void,
    input logic [AXI_ID_BITS-1:0] rd_void_id   [2],
    input logic [            1:0] wr_take,
    input logic [AXI_ID_BITS-1:0] wr_take_id   [2],
    input logic [            1:0] wr_answer,
    input logic [AXI_ID_BITS-1:0] wr_answer_id [2],
    input logic [            1:0] wr_answer_err,

    // COMPLETION CLIENT
    input logic                             cpl_take,
    input logic         [AXI_ADDR_BITS-1:0] cpl_addr,
    input field_bytes_t                     cpl_bytes,
    input func_t                            cpl_func,
    input logic         [  AXI_ID_BITS-1:0] cpl_id,
    input logic                             cpl_data_ready,
    input logic                             cpl_word
);

  localparam int unsigned BEAT_BITS = $clog2(AXI_STRB_BITS);

  // REQUEST CHANNELS HELD
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_aruser
  ));

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awuser
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // OUTPUTS IN RESET
  arvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid);

  awvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid);

  wvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_wvalid);

  rready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_rready);

  bready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_bready);

  // BURST SHAPE
  ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen < 8'd16 && m_axi_arsize == 3'(BEAT_BITS) &&
      m_axi_arburst == AXI_BURST_INCR && m_axi_araddr[BEAT_BITS-1:0] == '0 &&
      {1'b0, m_axi_araddr[11:BEAT_BITS]} + 9'(m_axi_arlen) < 9'd256);

  aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen < 8'd16 && m_axi_awsize == 3'(BEAT_BITS) &&
      m_axi_awburst == AXI_BURST_INCR && m_axi_awaddr[BEAT_BITS-1:0] == '0 &&
      {1'b0, m_axi_awaddr[11:BEAT_BITS]} + 9'(m_axi_awlen) < 9'd256);

  // OUTSTANDING BURSTS
  int reads_open;
  int writes_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
    end else begin
      reads_open <= reads_open + int'(m_axi_arvalid && m_axi_arready) -
          int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open <= writes_open + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_bvalid && m_axi_bready);
    end
  end

  reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_open >= 0 && reads_open <= AXI_MAX_READS);

  writes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      writes_open >= 0 && writes_open <= AXI_MAX_WRITES);

  // FUNCTION RESET
  ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) fnrst_ack |-> fnrst_valid);

  ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fnrst_ack |=> !fnrst_ack);

  logic acked_in_set;

  always_ff @(posedge clk) begin
    if (!rst_n || !fnrst_valid) acked_in_set <= 1'b0;
    else if (fnrst_ack) acked_in_set <= 1'b1;
  end

  one_ack_per_set :
  assert property (@(posedge clk) disable iff (!rst_n) fnrst_ack |-> !acked_in_set);

  set_stable_until_ack :
  assert property (@(posedge clk) disable iff (!rst_n) fnrst_valid && $past(
      fnrst_valid
  ) |-> $stable(
      fnrst_funcs
  ));

  // Every burst of the set has left AR and AW and has its B
  ack_with_no_burst_of_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      fnrst_ack |-> !(m_axi_arvalid && fnrst_funcs[m_axi_aruser]) &&
      !(m_axi_awvalid && fnrst_funcs[m_axi_awuser]));
  // CLIENT ANSWERS
  // Every accepted request has at most one answer, its last read word or its write response.
  // The open reads of each ID are kept in order with their functions. A void of the ID or a
  // reset of the function removes them, and their words must not reach the client afterwards.
  localparam int unsigned NUM_IDS = 1 << AXI_ID_BITS;

  logic [FUNC_BITS-1:0] rd_open[NUM_IDS][$];
  logic [5:0] wr_open[2][NUM_IDS];
  logic [NUM_IDS-1:0] rd_stray;
  logic [NUM_IDS-1:0] wr_stray;

  always_comb begin
    for (int id = 0; id < NUM_IDS; id++) begin
      rd_stray[id] = 1'b0;
      wr_stray[id] = 1'b0;
      for (int port = 0; port < 2; port++) begin
        if (rd_word[port] && rd_word_id[port] == AXI_ID_BITS'(id) && rd_open[id].size() == 0) begin
          rd_stray[id] = 1'b1;
        end
        if (wr_answer[port] && wr_answer_id[port] == AXI_ID_BITS'(id) && wr_open[port][id] == '0) begin
          wr_stray[id] = 1'b1;
        end
      end
      if (rd_word == 2'b11 && rd_word_id[0] == rd_word_id[1]) rd_stray[id] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        rd_open[id].delete();
        wr_open[0][id] <= '0;
        wr_open[1][id] <= '0;
      end
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (rd_word[port] && rd_word_last[port] && rd_open[rd_word_id[port]].size() != 0) begin
          void'(rd_open[rd_word_id[port]].pop_front());
        end
      end

      for (int id = 0; id < NUM_IDS; id++) begin
        for (int port = 0; port < 2; port++) begin
          if (rd_void[port] && rd_void_id[port] == AXI_ID_BITS'(id)) rd_open[id].delete();
        end
        if (fnrst_valid) begin
          for (int index = rd_open[id].size() - 1; index >= 0; index--) begin
            if (fnrst_funcs[rd_open[id][index]]) rd_open[id].delete(index);
          end
        end
      end

      for (int port = 0; port < 2; port++) begin
        if (rd_take[port] && !(fnrst_valid && fnrst_funcs[rd_take_func[port]])) begin
          rd_open[rd_take_id[port]].push_back(rd_take_func[port]);
        end
        for (int id = 0; id < NUM_IDS; id++) begin
          wr_open[port][id] <= wr_open[port][id] +
              6'(wr_take[port] && wr_take_id[port] == AXI_ID_BITS'(id)) -
              6'(wr_answer[port] && wr_answer_id[port] == AXI_ID_BITS'(id));
        end
      end
    end
  end

  read_word_of_open_request :
  assert property (@(posedge clk) disable iff (!rst_n) rd_stray == '0);

  write_answered_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_stray == '0);

  // COMPLETION WORDS AFTER THEIR AW
  // The queue manager fixes a completion's status in the cycle after it first sees data_ready,
  // and the tamper rule places the completion by the first cycle its AW is valid. So data_ready
  // of a completion write must not rise before that write's first AW has been valid at the
  // port. Every accepted completion write is kept in order with its bursts still to come at AW
  // and its words still to be taken. A function reset drops none of them, because their bursts
  // go out with zero strobes and their words are still taken.
  localparam int unsigned CPL_DEPTH = 16;
  localparam int unsigned CPL_INDEX_BITS = $clog2(CPL_DEPTH);

  logic [AXI_ADDR_BITS-1:0] cpl_next_addr[CPL_DEPTH];  // address of the next AW
  logic [AXI_ID_BITS-1:0] cpl_write_id[CPL_DEPTH];
  func_t cpl_write_func[CPL_DEPTH];
  int cpl_beats_left[CPL_DEPTH];  // beats not yet seen at AW
  int cpl_words_left[CPL_DEPTH];
  logic [CPL_DEPTH-1:0] cpl_shown;  // first AW valid in an earlier cycle

  int cpl_pushed;
  int cpl_aw_done;  // writes with every AW seen
  int cpl_words_done;  // writes with every word taken
  logic aw_waiting;
  logic aw_first;
  logic [CPL_INDEX_BITS-1:0] aw_slot;
  logic [CPL_INDEX_BITS-1:0] word_slot;
  logic cpl_aw_open;
  logic cpl_words_open;
  logic cpl_aw_match;

  assign aw_first = m_axi_awvalid && !aw_waiting;
  assign aw_slot = CPL_INDEX_BITS'(cpl_aw_done);
  assign word_slot = CPL_INDEX_BITS'(cpl_words_done);
  assign cpl_aw_open = cpl_aw_done != cpl_pushed;
  assign cpl_words_open = cpl_words_done != cpl_pushed;
  assign cpl_aw_match = aw_first && cpl_aw_open && m_axi_awaddr == cpl_next_addr[aw_slot] &&
      m_axi_awid == cpl_write_id[aw_slot] && m_axi_awuser == cpl_write_func[aw_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_pushed <= 0;
      cpl_aw_done <= 0;
      cpl_words_done <= 0;
      cpl_shown <= '0;
      aw_waiting <= 1'b0;
    end else begin
      aw_waiting <= m_axi_awvalid && !m_axi_awready;

      if (cpl_aw_match) begin
        cpl_shown[aw_slot] <= 1'b1;
        cpl_next_addr[aw_slot] <= m_axi_awaddr + ((AXI_ADDR_BITS'(m_axi_awlen) + 1) << BEAT_BITS);
        cpl_beats_left[aw_slot] <= cpl_beats_left[aw_slot] - int'(m_axi_awlen) - 1;
        if (cpl_beats_left[aw_slot] <= int'(m_axi_awlen) + 1) cpl_aw_done <= cpl_aw_done + 1;
      end

      if (cpl_word && cpl_words_open) begin
        cpl_words_left[word_slot] <= cpl_words_left[word_slot] - 1;
        if (cpl_words_left[word_slot] == 1) cpl_words_done <= cpl_words_done + 1;
      end

      if (cpl_take) begin
        cpl_next_addr[CPL_INDEX_BITS'(cpl_pushed)] <= {
          cpl_addr[AXI_ADDR_BITS-1:BEAT_BITS], BEAT_BITS'(0)
        };
        cpl_write_id[CPL_INDEX_BITS'(cpl_pushed)] <= cpl_id;
        cpl_write_func[CPL_INDEX_BITS'(cpl_pushed)] <= cpl_func;
        cpl_beats_left[CPL_INDEX_BITS'(cpl_pushed)] <=
            ((int'(cpl_addr[BEAT_BITS-1:0]) + int'(cpl_bytes) - 1) >> BEAT_BITS) + 1;
        cpl_words_left[CPL_INDEX_BITS'(cpl_pushed)] <= (int'(cpl_bytes) + 7) >> 3;
        cpl_shown[CPL_INDEX_BITS'(cpl_pushed)] <= 1'b0;
        cpl_pushed <= cpl_pushed + 1;
      end
    end
  end

  completion_model_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_pushed - cpl_aw_done < CPL_DEPTH && cpl_pushed - cpl_words_done < CPL_DEPTH);

  completion_data_ready_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_data_ready |-> cpl_words_open &&
      (cpl_shown[word_slot] || (cpl_aw_match && aw_slot == word_slot)));


  // COVER POINTS
  // Each error response on each channel, the queue manager's by its AXI ID
  logic r_beat;
  logic b_beat;

  assign r_beat = m_axi_rvalid && m_axi_rready;
  assign b_beat = m_axi_bvalid && m_axi_bready;

  descriptor_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_beat && m_axi_rid == AXI_ID_QM && m_axi_rresp == AXI_RESP_SLVERR);

  descriptor_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_beat && m_axi_rid == AXI_ID_QM && m_axi_rresp == AXI_RESP_DECERR);

  operand_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_beat && m_axi_rid != AXI_ID_QM && m_axi_rresp == AXI_RESP_SLVERR);

  operand_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_beat && m_axi_rid != AXI_ID_QM && m_axi_rresp == AXI_RESP_DECERR);

  completion_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_beat && m_axi_bid == AXI_ID_QM && m_axi_bresp == AXI_RESP_SLVERR);

  completion_write_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_beat && m_axi_bid == AXI_ID_QM && m_axi_bresp == AXI_RESP_DECERR);

  result_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_beat && m_axi_bid != AXI_ID_QM && m_axi_bresp == AXI_RESP_SLVERR);

  result_write_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_beat && m_axi_bid != AXI_ID_QM && m_axi_bresp == AXI_RESP_DECERR);

  descriptor_word_error :
  cover property (@(posedge clk) disable iff (!rst_n) rd_word[0] && rd_word_err[0]);

  operand_word_error :
  cover property (@(posedge clk) disable iff (!rst_n) rd_word[1] && rd_word_err[1]);

  completion_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) wr_answer[0] && wr_answer_err[0]);

  result_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) wr_answer[1] && wr_answer_err[1]);

endmodule

bind msl_dma msl_dma_chk u_msl_dma_chk (
    .fnrst_valid(fnrst.valid),
    .fnrst_funcs(fnrst.funcs),
    .fnrst_ack(fnrst.ack),
    .rd_take({stage_rd.req_valid && stage_rd.req_ready, desc_rd.req_valid && desc_rd.req_ready}),
    .rd_take_id('{desc_rd.req_id, stage_rd.req_id}),
    .rd_take_func('{desc_rd.req_func, stage_rd.req_func}),
    .rd_word({
      stage_rd.data_valid && stage_rd.data_ready, desc_rd.data_valid && desc_rd.data_ready
    }),
    .rd_word_last({stage_rd.data_last, desc_rd.data_last}),
    .rd_word_id('{desc_rd.data_id, stage_rd.data_id}),
    .rd_word_err({stage_rd.data_err, desc_rd.data_err}),
    .rd_void({stage_rd.void_valid, desc_rd.void_valid}),
    .rd_void_id('{desc_rd.void_id, stage_rd.void_id}),
    .wr_take({unload_wr.req_valid && unload_wr.req_ready, cpl_wr.req_valid && cpl_wr.req_ready}),
    .wr_take_id('{cpl_wr.req_id, unload_wr.req_id}),
    .wr_answer({unload_wr.rsp_valid && unload_wr.rsp_ready, cpl_wr.rsp_valid && cpl_wr.rsp_ready}),
    .wr_answer_id('{cpl_wr.rsp_id, unload_wr.rsp_id}),
    .wr_answer_err({unload_wr.rsp_err, cpl_wr.rsp_err}),
    .cpl_take(cpl_wr.req_valid && cpl_wr.req_ready),
    .cpl_addr(cpl_wr.req_addr),
    .cpl_bytes(cpl_wr.req_bytes),
    .cpl_func(cpl_wr.req_func),
    .cpl_id(cpl_wr.req_id),
    .cpl_data_ready(cpl_wr.data_ready),
    .cpl_word(cpl_wr.data_valid && cpl_wr.data_ready),
    .*
);
