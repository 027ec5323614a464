// Fetch-to-completion age of every job-table entry against a bound from the observed waits
module msl_qm_progress
  import msl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ENTRY EVENTS
    input logic                  fetch_end_valid,
    input job_t                  fetch_end_entry,
    input logic                  dispatch_valid,
    input job_t                  dispatch_entry,
    input logic                  end_valid,
    input job_t                  end_entry,
    input logic                  write_take_valid,
    input job_t                  write_take_entry,
    input queue_t                entry_queue     [NUM_JOBS],
    input func_t                 entry_func      [NUM_JOBS],
    input logic   [NUM_JOBS-1:0] entry_dropped,

    // DISTURBANCES
    input logic                  reset_valid,
    input logic [ NUM_FUNCS-1:0] reset_funcs,
    input logic                  tamper,
    input logic [ NUM_FUNCS-1:0] func_enable,
    input logic [NUM_QUEUES-1:0] ring_reset,

    // DISPATCHER AND MEMORY
    input logic job_valid,
    input logic job_ready,
    input logic wr_req_valid,
    input logic wr_req_ready,
    input logic wr_data_valid,
    input logic wr_data_ready,
    input logic wr_rsp_valid,

    output logic [NUM_JOBS-1:0] watched,
    output logic [        15:0] age      [NUM_JOBS],
    output logic [        15:0] wait_most,            // longest memory wait seen
    output logic [        15:0] job_most,             // longest dispatcher wait or run seen
    output logic [        31:0] bound
);

  // Completion writes outstanding at once, and cycles of the writer from a
  // take to its next take with no memory wait
  localparam int unsigned MAX_WRITES = 4;
  localparam int unsigned WRITE_CYCLES = 8;

  // WAITS SEEN
  // A wait counts the cycles a request, a completion word or an owed
  // response has waited so far, and the cycles the dispatcher has left a job
  // offered or kept it running. A word waits from its request until its
  // beat, whether or not the writer offers it yet.
  logic [        15:0] req_wait;
  logic [        15:0] data_wait;
  logic [        15:0] rsp_wait;
  logic [        15:0] offer_wait;
  logic [        15:0] run_age      [NUM_JOBS];
  logic [NUM_JOBS-1:0] running;
  logic [         2:0] owed;
  logic                words_owed;
  logic                beat_high;
  logic                last_beat;
  logic [        15:0] wait_history;
  logic [        15:0] job_history;

  function automatic logic [15:0] step(input logic [15:0] count, input logic waiting);
    if (!waiting) return '0;
    return (count == '1) ? count : count + 16'd1;
  endfunction

  function automatic logic [15:0] most(input logic [15:0] a, input logic [15:0] b);
    return (a > b) ? a : b;
  endfunction

  assign last_beat = wr_data_valid && wr_data_ready && beat_high;

  always_comb begin
    wait_most = most(wait_history, most(most(req_wait, data_wait), rsp_wait));
    job_most  = most(job_history, offer_wait);
    for (int e = 0; e < NUM_JOBS; e++) job_most = most(job_most, run_age[e]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_wait     <= '0;
      data_wait    <= '0;
      rsp_wait     <= '0;
      offer_wait   <= '0;
      owed         <= '0;
      words_owed   <= 1'b0;
      beat_high    <= 1'b0;
      wait_history <= '0;
      job_history  <= '0;
    end else begin
      req_wait     <= step(req_wait, wr_req_valid && !wr_req_ready);
      data_wait    <= step(data_wait, words_owed && !(wr_data_valid && wr_data_ready));
      rsp_wait     <= step(rsp_wait, (owed != '0) && !wr_rsp_valid);
      offer_wait   <= step(offer_wait, job_valid && !job_ready);
      owed         <= owed + 3'(last_beat) - 3'(wr_rsp_valid && (owed != '0));
      wait_history <= wait_most;
      job_history  <= job_most;
      if (wr_data_valid && wr_data_ready) beat_high <= !beat_high;
      if (wr_req_valid && wr_req_ready) words_owed <= 1'b1;
      else if (last_beat) words_owed <= 1'b0;
    end
  end

  // A set drops the running jobs of its own functions only. The others run
  // on, and their ages still raise the bound of the jobs behind them.
  for (genvar e = 0; e < NUM_JOBS; e++) begin : g_run
    logic run_dropped;

    assign run_dropped = reset_valid && reset_funcs[entry_func[e]];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        running[e] <= 1'b0;
        run_age[e] <= '0;
      end else if (dispatch_valid && dispatch_entry == job_t'(e)) begin
        running[e] <= 1'b1;
        run_age[e] <= '0;
      end else if (!running[e] || (end_valid && end_entry == job_t'(e)) || run_dropped) begin
        running[e] <= 1'b0;
        run_age[e] <= '0;
      end else begin
        run_age[e] <= step(run_age[e], 1'b1);
      end
    end
  end

  // BOUND
  // With waits of at most W cycles on memory and J on the dispatcher, an
  // entry is taken by the dispatcher within J + 1 cycles of its last beat
  // and ends within J more. One completion holds the writer for at most
  // WRITE_CYCLES + 3W cycles, and its response comes within MAX_WRITES
  // (W + 1) cycles of its last beat. Once an entry is ready, round-robin
  // serves at most every other entry before it, each after a free place in
  // the outstanding writes, and each older entry of its queue goes through
  // the writer and its response first.
  logic [31:0] write_hold;
  logic [31:0] response;
  logic [31:0] round;

  always_comb begin
    write_hold = 32'(WRITE_CYCLES) + 32'd3 * 32'(wait_most);
    response = 32'(MAX_WRITES) * (32'(wait_most) + 32'd1);
    round = 32'(NUM_JOBS) * (write_hold + 32'(wait_most) + 32'd1);
    bound = 32'd4 + 32'd2 * 32'(job_most) + 32'(NUM_JOBS - 1) * (round + write_hold + response + 32'd1) +
        round;
  end

  // AGES
  // An entry is followed from the last beat of its descriptor to the take
  // of its completion, and dropped from the check by a function reset, a
  // disable of its function, a ring reset of its queue or tamper.
  for (genvar e = 0; e < NUM_JOBS; e++) begin : g_age
    logic disturbed;

    assign disturbed = reset_valid || tamper || !func_enable[entry_func[e]] ||
        ring_reset[entry_queue[e]] || entry_dropped[e];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        watched[e] <= 1'b0;
        age[e]     <= '0;
      end else if (fetch_end_valid && fetch_end_entry == job_t'(e)) begin
        watched[e] <= !disturbed;
        age[e]     <= '0;
      end else if ((write_take_valid && write_take_entry == job_t'(e)) || disturbed) begin
        watched[e] <= 1'b0;
      end else if (watched[e]) begin
        age[e] <= step(age[e], 1'b1);
      end
    end
  end

endmodule
