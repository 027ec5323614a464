// Write responses: per-ID queues of issued bursts, B collection and one response per request
module msl_dma_wr_resp
  import msl_pkg::*;
  import msl_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ISSUED BURSTS
    input  logic                  push,
    input  axi_id_t               push_id,
    input  func_t                 push_func,
    input  logic                  push_port,
    input  logic                  push_first,
    input  logic                  push_last,
    output logic    [NUM_IDS-1:0] full,

    // AXI WRITE RESPONSE
    input  logic          m_axi_bvalid,
    output logic          m_axi_bready,
    input  axi_id_t       m_axi_bid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [1:0] m_axi_bresp,   // bit 1 marks SLVERR and DECERR
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          burst_done,

    // CLIENT RESPONSES
    output logic    [NUM_PORTS-1:0] rsp_valid,
    input  logic    [NUM_PORTS-1:0] rsp_ready,
    output axi_id_t                 rsp_id   [NUM_PORTS],
    output logic    [NUM_PORTS-1:0] rsp_err,

    // FUNCTION RESET
    input logic [NUM_FUNCS-1:0] kill_funcs,  // set in service, zero when none
    output logic kill_pending  // a burst of the set awaits its B
);

  localparam int unsigned PTR_BITS = $clog2(WR_ID_DEPTH);
  localparam int unsigned CNT_BITS = $clog2(WR_ID_DEPTH + 1);

  typedef struct packed {
    func_t func;
    logic  port;
    logic  first;
    logic  last;
  } entry_t;

  entry_t                    entries    [NUM_IDS] [WR_ID_DEPTH];
  logic    [WR_ID_DEPTH-1:0] occupied   [NUM_IDS];
  logic    [   PTR_BITS-1:0] rd_ptr     [NUM_IDS];
  logic    [   PTR_BITS-1:0] wr_ptr     [NUM_IDS];
  logic    [   CNT_BITS-1:0] count      [NUM_IDS];
  logic    [    NUM_IDS-1:0] error_seen;

  // B CAPTURE
  logic                      b_valid;
  axi_id_t                   b_id;
  logic                      b_err;
  logic                      b_take;
  entry_t                    head;
  logic                      head_err;
  logic                      answer;

  // One B every other cycle at most, which keeps the per-ID queue lookup off the bready output
  assign m_axi_bready = rst_n && !b_valid;
  assign head = entries[b_id][rd_ptr[b_id]];
  assign head_err = b_err || (!head.first && error_seen[b_id]);
  // The queue manager counts on one response per completion write, a reset
  // function's too, so only the dispatcher's responses are dropped here.
  assign answer = head.last && ((head.port == PORT_QM) || !func_hit(kill_funcs, head.func));
  // The last B of a request waits for its response register even when the function is being
  // reset, which keeps the reset inputs off the bready path
  assign b_take = b_valid && (!head.last || !rsp_valid[head.port]);
  assign burst_done = b_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else if (m_axi_bready) begin
      b_valid <= m_axi_bvalid;
    end else if (b_take) begin
      b_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_id  <= m_axi_bid;
      b_err <= m_axi_bresp[1];
    end
  end

  // QUEUES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        rd_ptr[id] <= '0;
        wr_ptr[id] <= '0;
        count[id] <= '0;
        occupied[id] <= '0;
      end
      error_seen <= '0;
    end else begin
      for (int id = 0; id < NUM_IDS; id++) begin
        logic do_push;
        logic do_pop;
        do_push = push && (push_id == axi_id_t'(id));
        do_pop  = b_take && (b_id == axi_id_t'(id)) && (count[id] != '0);
        if (do_push) begin
          wr_ptr[id] <= wr_ptr[id] + PTR_BITS'(1);
          occupied[id][wr_ptr[id]] <= 1'b1;
        end
        if (do_pop) begin
          rd_ptr[id] <= rd_ptr[id] + PTR_BITS'(1);
          occupied[id][rd_ptr[id]] <= 1'b0;
          error_seen[id] <= head_err;
        end
        count[id] <= count[id] + CNT_BITS'(do_push) - CNT_BITS'(do_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entries[push_id][wr_ptr[push_id]] <= '{
          func: push_func,
          port: push_port,
          first: push_first,
          last: push_last
      };
    end
  end

  always_comb begin
    kill_pending = 1'b0;
    for (int id = 0; id < NUM_IDS; id++) begin
      full[id] = (count[id] == CNT_BITS'(WR_ID_DEPTH));
      for (int slot = 0; slot < WR_ID_DEPTH; slot++) begin
        if (occupied[id][slot] && func_hit(kill_funcs, entries[id][slot].func)) begin
          kill_pending = 1'b1;
        end
      end
    end
  end

  // RESPONSES
  func_t rsp_func[NUM_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (b_take && answer && (head.port == 1'(port))) begin
          rsp_valid[port] <= 1'b1;
        end else if (rsp_ready[port] || ((1'(port) != PORT_QM) && func_hit(
                kill_funcs, rsp_func[port]
            ))) begin
          rsp_valid[port] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (b_take && answer && (head.port == 1'(port))) begin
        rsp_id[port]   <= b_id;
        rsp_err[port]  <= head_err;
        rsp_func[port] <= head.func;
      end
    end
  end

endmodule
