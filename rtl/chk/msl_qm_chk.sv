// Stream handshakes and reset acknowledge of msl_qm
module msl_qm_chk
  import msl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic irq_valid,
    input logic irq_ready,
    input queue_t irq_queue,
    input func_t irq_func,
    input logic rd_req_valid,
    input logic rd_req_ready,
    input addr_t rd_req_addr,
    input logic wr_req_valid,
    input logic wr_req_ready,
    input addr_t wr_req_addr,
    input func_t wr_req_func,
    input logic wr_data_valid,
    input logic wr_data_ready,
    input logic [63:0] wr_data,
    input logic reset_valid,
    input logic [NUM_FUNCS-1:0] reset_flr,
    input logic reset_ack,
    input logic [NUM_FUNCS-1:0] func_running,
    input logic [NUM_FUNCS-1:0] flr_waiting,

    // RING ORDER
    input addr_t                   sq_base      [NUM_QUEUES],
    input addr_t                   cq_base      [NUM_QUEUES],
    input logic   [           3:0] log2_size    [NUM_QUEUES],
    input func_t                   bind_func    [NUM_QUEUES],
    input logic   [NUM_QUEUES-1:0] ring_reset,
    input logic   [NUM_QUEUES-1:0] idle,
    input logic   [NUM_QUEUES-1:0] cpl_error,
    input logic   [ NUM_FUNCS-1:0] reset_funcs,
    input logic                    fetch_discard,
    input queue_t                  fetch_queue,
    input queue_t                  cpl_queue,

    // DESCRIPTOR HAND-OVER
    input logic fetch_last_beat,
    input logic fetch_error,
    input logic fetch_tamper,
    input logic fetch_in_reset,
    input logic fetch_out_full,

    // FETCH TO COMPLETION
    input logic                  tamper,
    input logic                  fetch_end_valid,
    input job_t                  fetch_entry,
    input logic                  dispatch_valid,
    input job_t                  dispatch_entry,
    input logic                  job_valid,
    input logic                  job_ready,
    input logic                  end_valid,
    input job_t                  end_entry,
    input logic                  write_take_valid,
    input job_t                  write_take_entry,
    input queue_t                entry_queue     [NUM_JOBS],
    input func_t                 entry_func      [NUM_JOBS],
    input logic   [NUM_JOBS-1:0] entry_dropped,
    input logic                  wr_rsp_valid,

    // QUEUE STATE
    input logic [NUM_QUEUES-1:0] phase,
    input logic [NUM_QUEUES-1:0] queue_error,
    input logic [NUM_QUEUES-1:0] has_work,
    input logic [NUM_QUEUES-1:0] queue_ok,
    input logic [ NUM_FUNCS-1:0] func_ok,
    input logic [NUM_QUEUES-1:0] eligible
);

  interrupt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_valid && !irq_ready |=> irq_valid && $stable(
      irq_queue
  ) && $stable(
      irq_func
  ));

  descriptor_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ));

  // No completion request is taken while its function's reset waits. A
  // disabled function's set clears the wait, and its completions with a
  // reserved CQ slot are written afterwards, unless an FLR of the function
  // waits by then.
  logic [NUM_FUNCS-1:0] set_served;

  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_served
    always_ff @(posedge clk) begin
      if (!rst_n || func_running[f]) set_served[f] <= 1'b0;
      else if (reset_valid && reset_funcs[f]) set_served[f] <= 1'b1;
    end
  end

  // A completion of a function whose FLR is in service is withdrawn at its
  // request. The DMA holds such a request without taking anything from it.
  // One whose function stops running (its reset waits) is withdrawn until
  // the set is served.
  completion_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready && !(reset_valid && reset_flr[wr_req_func]) |=>
      (wr_req_valid && $stable(
      wr_req_addr
  )) || (!func_running[wr_req_func] && !set_served[wr_req_func]) || flr_waiting[wr_req_func]);

  completion_not_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && wr_req_ready |->
      (reset_valid && reset_funcs[wr_req_func]) ||
      ((func_running[wr_req_func] || set_served[wr_req_func]) && !flr_waiting[wr_req_func]));

  completion_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      wr_data
  ));

  ack_during_request :
  assert property (@(posedge clk) disable iff (!rst_n) reset_ack |-> reset_valid);

  one_ack_per_request :
  assert property (@(posedge clk) disable iff (!rst_n) reset_ack |=> !reset_ack);

  logic acked_in_set;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_valid) acked_in_set <= 1'b0;
    else if (reset_ack) acked_in_set <= 1'b1;
  end

  one_ack_per_set :
  assert property (@(posedge clk) disable iff (!rst_n) reset_ack |-> !acked_in_set);
  // RING ORDER
  // A ring restarts on a ring reset or an FLR of its function. While none of its jobs has
  // been dropped since, every fetched descriptor has exactly one completion, in ring order.
  localparam int unsigned COUNT_BITS = RING_IDX_BITS + 1;

  logic                       reset_seen;
  logic                       rd_request;
  logic                       wr_request;
  logic                       wr_first_beat;
  logic                       wr_second_beat;
  logic                       wr_beat_high;
  logic      [NUM_QUEUES-1:0] dropped;
  logic      [NUM_QUEUES-1:0] restart;
  logic      [NUM_QUEUES-1:0] clean;
  logic      [NUM_QUEUES-1:0] epoch;
  logic      [NUM_QUEUES-1:0] cpl_phase;
  logic      [NUM_QUEUES-1:0] lost;
  ring_idx_t                  fetch_next     [NUM_QUEUES];
  ring_idx_t                  cpl_next       [NUM_QUEUES];
  logic      [COUNT_BITS-1:0] open_count     [NUM_QUEUES];
  ring_idx_t                  ring_mask      [NUM_QUEUES];
  queue_t                     beat_queue;
  ring_idx_t                  beat_index;
  logic                       beat_clean;
  logic                       beat_epoch;
  logic                       beat_phase;
  ring_idx_t                  beat_slot;

  assign rd_request = rd_req_valid && rd_req_ready && !fetch_discard;
  assign wr_request = wr_req_valid && wr_req_ready;
  assign wr_first_beat = wr_data_valid && wr_data_ready && !wr_beat_high;
  assign wr_second_beat = wr_data_valid && wr_data_ready && wr_beat_high;
  assign beat_slot = (wr_data[32+:RING_IDX_BITS] - ring_idx_t'(1)) & ring_mask[beat_queue];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen   <= 1'b0;
      wr_beat_high <= 1'b0;
    end else begin
      reset_seen <= reset_valid;
      if (wr_first_beat) wr_beat_high <= 1'b1;
      else if (wr_second_beat) wr_beat_high <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_request) begin
      beat_queue <= cpl_queue;
      beat_index <= cpl_next[cpl_queue];
      beat_clean <= clean[cpl_queue];
      beat_epoch <= epoch[cpl_queue];
      beat_phase <= cpl_phase[cpl_queue];
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_ring
    logic fetch_hit;
    logic cpl_hit;
    logic done_hit;

    assign ring_mask[q] = ~({RING_IDX_BITS{1'b1}} << log2_size[q]);
    assign dropped[q] = reset_valid && !reset_seen && reset_funcs[bind_func[q]];
    assign restart[q] = ring_reset[q] || (dropped[q] && reset_flr[bind_func[q]]);
    assign fetch_hit = rd_request && (fetch_queue == queue_t'(q));
    assign cpl_hit = wr_request && (cpl_queue == queue_t'(q));
    assign done_hit = wr_first_beat && (beat_queue == queue_t'(q)) && beat_clean &&
        (beat_epoch == epoch[q]);
    assign lost[q] = clean[q] && !cpl_error[q] && idle[q] && (open_count[q] != '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        epoch[q] <= 1'b0;
      end else if (restart[q]) begin
        epoch[q] <= !epoch[q];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || restart[q]) begin
        clean[q]      <= 1'b1;
        fetch_next[q] <= '0;
        cpl_next[q]   <= '0;
        cpl_phase[q]  <= 1'b1;
        open_count[q] <= '0;
      end else begin
        if (dropped[q]) clean[q] <= 1'b0;
        if (fetch_hit) fetch_next[q] <= (fetch_next[q] + ring_idx_t'(1)) & ring_mask[q];
        if (cpl_hit) begin
          cpl_next[q] <= (cpl_next[q] + ring_idx_t'(1)) & ring_mask[q];
          if (((cpl_next[q] + ring_idx_t'(1)) & ring_mask[q]) == '0) cpl_phase[q] <= !cpl_phase[q];
        end
        open_count[q] <= open_count[q] + COUNT_BITS'(fetch_hit && clean[q]) - COUNT_BITS'(done_hit);
      end
    end
  end

  fetch_in_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_request && clean[fetch_queue] |->
      rd_req_addr == sq_base[fetch_queue] + addr_t'({fetch_next[fetch_queue], 6'b0}));

  completion_in_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_request |-> wr_req_addr == cq_base[cpl_queue] + addr_t'({cpl_next[cpl_queue], 4'b0}));

  completion_of_fetched_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_first_beat && beat_clean && beat_epoch == epoch[beat_queue] |->
      open_count[beat_queue] != '0 && beat_slot == beat_index);

  completion_phase :
  assert property (@(posedge clk) disable iff (!rst_n) wr_second_beat |-> wr_data[56] == beat_phase);

  fetched_descriptor_completed :
  assert property (@(posedge clk) disable iff (!rst_n) lost == '0);

  // A good descriptor is held for the dispatcher, whatever the set in service drops
  descriptor_held_for_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_last_beat && !fetch_discard && !fetch_error && !fetch_tamper && !fetch_in_reset |=>
      fetch_out_full);

  // FETCH TO COMPLETION
  // Every fetched descriptor's completion is taken for writing within a
  // bound set by the longest memory and dispatcher waits seen so far
  logic [NUM_JOBS-1:0] progress_watched;
  logic [        15:0] progress_age     [NUM_JOBS];
  logic [        15:0] unused_wait_most;
  logic [        15:0] unused_job_most;
  logic [        31:0] progress_bound;

  msl_qm_progress u_progress (
      .clk             (clk),
      .rst_n           (rst_n),
      .fetch_end_valid (fetch_end_valid),
      .fetch_end_entry (fetch_entry),
      .dispatch_valid  (dispatch_valid),
      .dispatch_entry  (dispatch_entry),
      .end_valid       (end_valid),
      .end_entry       (end_entry),
      .write_take_valid(write_take_valid),
      .write_take_entry(write_take_entry),
      .entry_queue     (entry_queue),
      .entry_func      (entry_func),
      .entry_dropped   (entry_dropped),
      .reset_valid     (reset_valid),
      .reset_funcs     (reset_funcs),
      .tamper          (tamper),
      .func_enable     (func_running),
      .ring_reset      (ring_reset),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .wr_req_valid    (wr_req_valid),
      .wr_req_ready    (wr_req_ready),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (wr_data_ready),
      .wr_rsp_valid    (wr_rsp_valid),
      .watched         (progress_watched),
      .age             (progress_age),
      .wait_most       (unused_wait_most),
      .job_most        (unused_job_most),
      .bound           (progress_bound)
  );

  for (genvar e = 0; e < NUM_JOBS; e++) begin : g_progress
    completion_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        progress_watched[e] |-> 32'(progress_age[e]) < progress_bound);
  end


  // COVER POINTS
  // The arbiter registers eligible from the other terms, so those are taken a cycle late
  logic [NUM_QUEUES-1:0] phase_q;
  logic [NUM_QUEUES-1:0] ring_reset_q;
  logic [NUM_QUEUES-1:0] has_work_q;
  logic [NUM_QUEUES-1:0] queue_ok_q;
  logic [NUM_QUEUES-1:0] func_ok_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q      <= '1;
      ring_reset_q <= '0;
      has_work_q   <= '0;
      queue_ok_q   <= '0;
      func_ok_q    <= '0;
    end else begin
      phase_q      <= phase;
      ring_reset_q <= ring_reset;
      has_work_q   <= has_work;
      queue_ok_q   <= queue_ok;
      for (int q = 0; q < NUM_QUEUES; q++) func_ok_q[q] <= func_ok[bind_func[q]];
    end
  end

  cq_phase_wraps_to_zero :
  cover property (@(posedge clk) disable iff (!rst_n) |(phase_q & ~phase));

  cq_phase_wraps_to_one :
  cover property (@(posedge clk) disable iff (!rst_n) |(~phase_q & phase & ~ring_reset_q));

  completion_with_phase_zero :
  cover property (@(posedge clk) disable iff (!rst_n) wr_second_beat && !wr_data[56]);

  queue_held_by_own_cap :
  cover property (@(posedge clk) disable iff (!rst_n) |(has_work & ~queue_ok & ~queue_error));

  queue_held_by_function_cap :
  cover property (@(posedge clk) disable iff (!rst_n) |(has_work_q & queue_ok_q & ~func_ok_q));

  queue_held_by_completion_space :
  cover property (@(posedge clk) disable iff (!rst_n) |(has_work_q & queue_ok_q & func_ok_q & ~eligible));

  queue_stopped_by_error :
  cover property (@(posedge clk) disable iff (!rst_n) |(has_work & queue_error));

  queue_stopped_by_completion_error :
  cover property (@(posedge clk) disable iff (!rst_n) |cpl_error);

  queue_dropped_by_reset :
  cover property (@(posedge clk) disable iff (!rst_n) |dropped);

  queue_ring_restarted :
  cover property (@(posedge clk) disable iff (!rst_n) |ring_reset);

  queue_idle :
  cover property (@(posedge clk) disable iff (!rst_n) |(idle & ~has_work));

  descriptor_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_last_beat && fetch_error);

endmodule

bind msl_qm msl_qm_chk u_msl_qm_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .irq_valid       (irq_valid),
    .irq_ready       (irq_ready),
    .irq_queue       (irq_queue),
    .irq_func        (irq_func),
    .rd_req_valid    (desc_rd.req_valid),
    .rd_req_ready    (desc_rd.req_ready),
    .rd_req_addr     (desc_rd.req_addr),
    .wr_req_valid    (cpl_wr.req_valid),
    .wr_req_ready    (cpl_wr.req_ready),
    .wr_req_addr     (cpl_wr.req_addr),
    .wr_req_func     (cpl_wr.req_func),
    .wr_data_valid   (cpl_wr.data_valid),
    .wr_data_ready   (cpl_wr.data_ready),
    .wr_data         (cpl_wr.data),
    .reset_valid     (fnrst.valid),
    .reset_flr       (fnrst.flr),
    .reset_ack       (fnrst.ack),
    .func_running    (qcfg.func_enable),
    .flr_waiting     (qcfg.flr_waiting),
    .sq_base         (qcfg.sq_base),
    .cq_base         (qcfg.cq_base),
    .log2_size       (qcfg.log2_size),
    .bind_func       (qcfg.bind_func),
    .ring_reset      (qcfg.ring_reset),
    .idle            (qcfg.idle),
    .cpl_error       (qcfg.cpl_error),
    .reset_funcs     (fnrst.funcs),
    .fetch_discard   (u_fetch.discard),
    .fetch_queue     (u_fetch.queue),
    .cpl_queue       (u_cpl.queue),
    .fetch_last_beat (u_fetch.last_beat),
    .fetch_error     (u_fetch.fetch_end_error),
    .fetch_tamper    (u_fetch.entry_tamper[u_fetch.entry]),
    .fetch_in_reset  (u_fetch.reset_funcs[u_fetch.func]),
    .fetch_out_full  (u_fetch.out_full),
    .tamper          (tamper),
    .fetch_end_valid (fetch_end_valid),
    .fetch_entry     (fetch_entry),
    .dispatch_valid  (dispatch_valid),
    .dispatch_entry  (dispatch_entry),
    .job_valid       (job.job_valid),
    .job_ready       (job.job_ready),
    .end_valid       (job.end_valid),
    .end_entry       (job.end_tag),
    .write_take_valid(write_take_valid),
    .write_take_entry(write_take_entry),
    .entry_queue     (entry_queue),
    .entry_func      (entry_func),
    .entry_dropped   (entry_dropped),
    .wr_rsp_valid    (cpl_wr.rsp_valid),
    .phase           (u_queues.phase),
    .queue_error     (u_queues.error),
    .has_work        (u_arb.has_work),
    .queue_ok        (u_arb.queue_ok),
    .func_ok         (u_arb.func_ok),
    .eligible        (u_arb.eligible)
);
