// FLOW AND SCRUB GATE
task automatic test_basic();
  reset_dut();
  scrub_done = 1'b0;

  // Bases placed so the slot offset carries into the upper address half
  setup_queue(0, 0, 3, 1, 4, 1'b1, 64'h3_0003_FF80, 64'h4_0000_FFE0);
  submit(0, 5);
  wait_cycles(200);
  check(fetch_count[0] == 0, "descriptor fetched before the scrub finished");
  scrub_done = 1'b1;
  drain("basic flow");
  check(written[0] == 5, $sformatf("%0d of 5 completions written", written[0]));
  check(qcfg.sq_head[0] == 5 && qcfg.idle[0], "SQ head and IDLE after the flow");
  check(irq_count >= 1, "no interrupt for an IRQ_ENABLE queue");
  check(max_reads_seen <= 1, "more than one descriptor read outstanding");
  verdict("qm_basic");
endtask

// WEIGHTED ROUND-ROBIN
task automatic test_wrr();
  int weights  [4] = '{1, 2, 3, 0};
  int remaining[4];
  int expected [$];
  int owner;
  int run;
  int mismatch;

  reset_dut();
  read_ready_pct   = 100;
  read_latency     = 2;
  data_gap_pct     = 0;
  job_ready_pct    = 100;
  end_delay_max    = 2;
  write_ready_pct  = 100;
  write_latency    = 2;
  consume_pct      = 100;
  qcfg.func_cap[0] = 5'd31;
  /*verilator unroll_disable*/
  for (int q = 0; q < 4; q++) begin
    setup_queue(q, 0, 6, weights[q], 15, 1'b0);
    remaining[q] = 40;
  end
  /*verilator unroll_disable*/
  for (int q = 0; q < 4; q++) submit(q, 40);
  drain("round-robin traffic");

  // Reference grant sequence while every queue with work stays eligible
  owner = 0;
  run   = 0;
  while (remaining[0] + remaining[1] + remaining[2] + remaining[3] != 0) begin
    int weight;
    weight = (weights[owner] == 0) ? 1 : weights[owner];
    if (!(remaining[owner] != 0 && run < weight)) begin
      /*verilator unroll_disable*/
      for (int step = 1; step <= 4; step++) begin
        if (remaining[(owner+step)%4] != 0) begin
          owner = (owner + step) % 4;
          break;
        end
      end
      run = 0;
    end
    expected.push_back(owner);
    remaining[owner]--;
    run++;
  end
  mismatch = -1;
  /*verilator unroll_disable*/
  for (int i = 0; i < expected.size(); i++) begin
    if (i >= fetch_order.size() || fetch_order[i] != expected[i]) begin
      mismatch = i;
      break;
    end
  end
  check(fetch_order.size() == expected.size(), $sformatf(
        "%0d fetches, expected %0d", fetch_order.size(), expected.size()));
  check(mismatch < 0, $sformatf(
        "grant %0d went to queue %0d, expected queue %0d",
        mismatch,
        (mismatch >= 0 && mismatch < fetch_order.size()) ? fetch_order[mismatch] : -1,
        (mismatch >= 0) ? expected[mismatch] : -1
        ));
  verdict("qm_wrr");
  read_ready_pct  = 70;
  read_latency    = 20;
  data_gap_pct    = 20;
  job_ready_pct   = 60;
  end_delay_max   = 30;
  write_ready_pct = 70;
  write_latency   = 12;
  consume_pct     = 30;
endtask

// QUEUE AND FUNCTION CAPS
task automatic test_caps();
  int per_queue[4];

  reset_dut();
  hold_ends = 1'b1;
  qcfg.func_cap[1] = 5'd3;
  setup_queue(0, 0, 4, 1, 2);
  setup_queue(1, 1, 4, 1, 4);
  setup_queue(2, 1, 4, 2, 4);
  setup_queue(3, 2, 4, 1, 0);
  submit(0, 6);
  submit(1, 6);
  submit(2, 6);
  submit(3, 2);
  wait_cycles(600);
  foreach (per_queue[q]) per_queue[q] = 0;
  foreach (running[t]) per_queue[running[t].queue]++;
  check(per_queue[0] == 2, $sformatf("queue with cap 2 has %0d jobs in flight", per_queue[0]));
  check(per_queue[1] + per_queue[2] == 3, $sformatf(
        "function with cap 3 has %0d jobs in flight", per_queue[1] + per_queue[2]));
  check(fetch_count[3] == 0, "queue with cap 0 fetched");
  check(!qcfg.idle[0] && qcfg.idle[3], "IDLE with jobs held");
  hold_ends = 1'b0;
  release_ends();
  qcfg.queue_cap[3] = 5'd4;
  drain("capped queues");
  check(written[0] == 6 && written[1] == 6 && written[2] == 6 && written[3] == 2,
        "completions of the capped queues");
  verdict("qm_caps");
endtask

// RING ORDER WITH ENDS IN REVERSE ORDER
task automatic test_out_of_order();
  int order[$];

  reset_dut();
  hold_ends = 1'b1;
  setup_queue(0, 0, 3, 1, 8);
  submit(0, 6);
  while (running.size() != 6) @(negedge clk);
  hold_ends = 1'b0;
  foreach (running[t]) order.push_back(t);
  order.sort() with (running[item].tag);
  /*verilator unroll_disable*/
  for (int i = order.size() - 1; i >= 0; i--) begin
    running[order[i]].held = 1'b0;
    running[order[i]].due  = cycle;
    wait_cycles(40);
    if (i != 0) check(written[0] == 0, "completion written before the oldest job ended");
  end
  drain("reverse-order ends");
  check(written[0] == 6, $sformatf("%0d of 6 completions", written[0]));
  verdict("qm_out_of_order");
endtask

// PHASE OVER WRAPS AND A FULL 4-ENTRY CQ
task automatic test_full_ring();
  int fetched;
  int done;

  reset_dut();
  auto_consume[0] = 1'b0;
  setup_queue(0, 0, 2, 1, 4);

  /*verilator unroll_disable*/
  for (int pass = 0; pass < 8; pass++) begin
    done = written[0];
    submit(0, 3);
    while (written[0] != done + 3 && cycle < TIMEOUT_CYCLES) @(negedge clk);
    check(written[0] == done + 3, $sformatf("pass %0d stalled", pass));
    wait_cycles(20);
    qcfg.cq_head[0] = ring_idx_t'(model_tail[0]);
  end

  // CQ holds size - 1 unread completions, so new work waits for the host
  done = written[0];
  submit(0, 3);
  while (written[0] != done + 3 && cycle < TIMEOUT_CYCLES) @(negedge clk);
  fetched = fetch_count[0];
  submit(0, 3);
  wait_cycles(300);
  check(fetch_count[0] == fetched, "fetch with the CQ full");
  qcfg.cq_head[0] = ring_idx_t'((int'(qcfg.cq_head[0]) + 1) % 4);
  wait_cycles(300);
  check(fetch_count[0] == fetched + 1, $sformatf(
        "%0d fetches after one CQ entry was read", fetch_count[0] - fetched));
  auto_consume[0] = 1'b1;
  drain("full ring");
  check(written[0] == 30, $sformatf("%0d of 30 completions", written[0]));
  verdict("qm_full_ring");
endtask

// DESCRIPTOR READ ERROR
task automatic test_desc_error();
  reset_dut();
  setup_queue(0, 0, 3, 1, 4);
  submit(0, 5, 2);
  drain("descriptor error");
  check(written[0] == 5, $sformatf("%0d of 5 completions", written[0]));
  check(dispatched_total == 4, $sformatf("%0d jobs dispatched, expected 4", dispatched_total));
  verdict("qm_desc_error");
endtask

// COMPLETION WRITE ERROR WITH YOUNGER JOBS
task automatic test_cpl_error();
  int fetched;

  reset_dut();
  hold_ends = 1'b1;
  setup_queue(0, 0, 3, 1, 8, 1'b0);
  setup_queue(1, 0, 3, 1, 4, 1'b1);
  submit(0, 6);
  while (running.size() != 6) @(negedge clk);
  write_error[cq_base_of[0]+16*2] = 1'b1;
  hold_ends = 1'b0;
  release_ends();
  submit(1, 3);
  while (!(qcfg.idle[0] && qcfg.error[0]) && cycle < TIMEOUT_CYCLES) @(negedge clk);
  wait_cycles(50);
  check(qcfg.error[0] && qcfg.cpl_error[0], "ERROR and CPL_ERROR after the failed write");
  check(qcfg.dropped[0] == 3, $sformatf("DROPPED %0d, expected 3", qcfg.dropped[0]));
  check(written[0] == 3, $sformatf("%0d completion writes, expected 3", written[0]));
  check(!irq_pending_model[0] && irq_count >= 1, "interrupt of the failed queue");

  // ERROR stops fetching until a ring reset
  fetched = fetch_count[0];
  submit(0, 1);
  wait_cycles(300);
  check(fetch_count[0] == fetched, "fetch from a queue in ERROR");
  qcfg.enable[0] = 1'b0;
  write_error.delete();
  ring_reset_queue(0);
  qcfg.enable[0] = 1'b1;
  check(!qcfg.error[0] && !qcfg.cpl_error[0] && qcfg.dropped[0] == 0 && qcfg.sq_head[0] == 0,
        "queue state after the ring reset");
  written[0] = 0;
  submit(0, 4);
  drain("after the completion error");
  check(written[0] == 4 && written[1] == 3, "completions after the ring reset");
  verdict("qm_cpl_error");
endtask

// FUNCTION LEVEL RESET WITH JOBS IN FLIGHT
task automatic test_flr(input bit voided, input string name);
  reset_dut();
  void_on_reset = voided;
  read_latency = 60;
  end_delay_max = 200;
  qcfg.func_cap[1] = 5'd8;
  setup_queue(0, 0, 4, 1, 4);
  setup_queue(1, 1, 4, 2, 4);
  setup_queue(2, 1, 4, 1, 4);
  setup_queue(3, 2, 4, 1, 4);
  /*verilator unroll_disable*/
  for (int q = 0; q < 4; q++) submit(q, 10);
  wait_cycles(700);
  function_reset(1, 1'b0, 1'b1, 400);
  check(qcfg.sq_head[1] == 0 && qcfg.sq_head[2] == 0, "SQ head of the reset function's queues");
  check(qcfg.idle[1] && qcfg.idle[2], "IDLE of the reset function's queues");
  drain("other functions after the FLR");
  check(written[0] == 10 && written[3] == 10, "completions of the other functions");

  // The function's queues start again from empty rings
  written[1] = 0;
  ring_reset_queue(1);
  qcfg.enable[1] = 1'b1;
  submit(1, 5);
  drain("queue after the FLR");
  check(written[1] == 5, $sformatf("%0d of 5 completions after the FLR", written[1]));
  verdict(name);
  read_latency  = 20;
  end_delay_max = 30;
endtask

// JOB-TABLE ENTRIES AND THE HELD JOB DURING A FUNCTION RESET
task automatic test_flr_entry_reuse();
  int start_cycle;

  reset_dut();
  hold_ends = 1'b1;
  setup_queue(0, 0, 4, 1, 12);
  setup_queue(1, 1, 4, 1, 8);
  submit(1, 4);
  while (running.size() != 4) @(negedge clk);
  submit(0, 3);
  while (running.size() != 7) @(negedge clk);

  // The next job of function 1 waits in front of a stalled dispatcher
  job_ready_pct = 0;
  submit(1, 1);
  start_cycle = cycle;
  while (!(job.job_valid && job.job_func == 1) && cycle - start_cycle < 2000) @(negedge clk);
  check(job.job_valid && job.job_func == 1, "job of function 1 not presented");
  submit(0, 4);

  // The dispatcher turns ready in the same cycle as the reset request
  @(posedge clk);
  job_ready_pct = 100;
  function_reset(1, 1'b0, 1'b1, 400);
  check(running.size() == 7, $sformatf(
        "%0d jobs running after the reset window, expected 7", running.size()));
  job_ready_pct = 60;
  hold_ends = 1'b0;
  release_ends();
  drain("after the entry reuse check");
  check(written[0] == 7, $sformatf("%0d of 7 completions of the PF queue", written[0]));
  verdict("qm_flr_entry_reuse");
endtask

// FLR WITH COMPLETION WRITES AWAITING THEIR RESPONSES
// The reset is acked at once. The late responses of function 1 raise no
// interrupt and free their entries, and function 2 completes as usual.
task automatic test_flr_cpl_in_flight();
  int start_cycle;
  bit in_flight;
  reset_dut();
  write_latency = 400;
  setup_queue(1, 1, 4, 1, 4);
  setup_queue(2, 2, 4, 1, 4);
  submit(1, 3);
  submit(2, 3);
  start_cycle = cycle;
  in_flight   = 1'b0;
  while (!in_flight && cycle - start_cycle < 2000) begin
    @(negedge clk);
    foreach (write_rsp_wait[i]) if (queue_of_cq(write_rsp_wait[i].addr) == 1) in_flight = 1'b1;
  end
  check(in_flight, "no completion of function 1 awaiting its response");
  function_reset(1, 1'b0, 1'b1, 10);
  drain("completions beside the reset");
  check(written[2] == 3, $sformatf("%0d of 3 completions of function 2", written[2]));
  check(qcfg.idle[1], "IDLE of the reset queue after its late responses");
  write_latency = 12;
  written[1] = 0;
  ring_reset_queue(1);
  qcfg.enable[1] = 1'b1;
  submit(1, 4);
  drain("queue after the reset");
  check(written[1] == 4, $sformatf("%0d of 4 completions after the reset", written[1]));
  verdict("qm_flr_cpl_in_flight");
endtask

// A SET IN SERVICE AND THE NEXT ONE WAITING
// Function 1's set is in service while the FLRs of functions 2 and 4 wait,
// so their fetch is already off. Their jobs that end in that time write no
// completion, and the next set drops them. Function 3 completes beside both.
task automatic test_cpl_held_behind_reset();
  reset_dut();
  hold_ends = 1'b1;
  setup_queue(1, 1, 4, 1, 4);
  setup_queue(2, 2, 4, 1, 4);
  setup_queue(3, 3, 4, 1, 4);
  setup_queue(4, 4, 4, 1, 4);
  submit(1, 2);
  submit(2, 2);
  submit(3, 2);
  submit(4, 2);
  while (running.size() != 8) @(negedge clk);
  qcfg.func_enable[1] = 1'b0;
  qcfg.func_enable[2] = 1'b0;
  qcfg.func_enable[4] = 1'b0;
  reset_waiting = (64'd1 << 2) | (64'd1 << 4);
  fork
    function_reset(1, 1'b0, 1'b1, 400);
    begin
      wait_cycles(20);
      hold_ends = 1'b0;
      release_ends();
    end
  join
  check(written[3] == 2, $sformatf("%0d of 2 completions of function 3", written[3]));
  check(written[2] == 0 && written[4] == 0, $sformatf(
        "%0d and %0d completions of functions 2 and 4 written while their set waited", written[2],
        written[4]));
  reset_set((64'd1 << 2) | (64'd1 << 4), (64'd1 << 2) | (64'd1 << 4), 20);
  check(written[2] == 0 && written[4] == 0, "completion of functions 2 and 4 after their set");
  qcfg.func_enable[1] = 1'b1;
  qcfg.func_enable[2] = 1'b1;
  qcfg.func_enable[4] = 1'b1;
  /*verilator unroll_disable*/
  for (int q = 1; q <= 4; q++) begin
    if (q == 3) continue;
    written[q] = 0;
    ring_reset_queue(q);
    qcfg.enable[q] = 1'b1;
    submit(q, 3);
  end
  drain("queues after both sets");
  check(written[1] == 3 && written[2] == 3 && written[4] == 3, $sformatf(
        "%0d, %0d and %0d of 3 completions after both sets", written[1], written[2], written[4]));
  verdict("qm_cpl_held_behind_reset");
endtask

// TWO FLRS IN ONE SET WITH SLOW MEMORY
// Jobs of functions 1 and 2 are in every stage when one set resets both.
// Both rings restart empty and function 3 completes every job.
task automatic test_flr_set(input bit voided, input string name);
  reset_dut();
  void_on_reset = voided;
  read_latency = 300;
  write_latency = 300;
  end_delay_max = 200;
  setup_queue(1, 1, 4, 2, 4);
  setup_queue(2, 2, 4, 1, 4);
  setup_queue(5, 2, 4, 1, 4);
  setup_queue(3, 3, 4, 1, 4);
  /*verilator unroll_disable*/
  for (int q = 1; q <= 5; q++) if (q != 4) submit(q, 10);
  wait_cycles(900);
  reset_set((64'd1 << 1) | (64'd1 << 2), (64'd1 << 1) | (64'd1 << 2), 400);
  check(qcfg.sq_head[1] == 0 && qcfg.sq_head[2] == 0 && qcfg.sq_head[5] == 0,
        "SQ heads of the set's queues");
  check(qcfg.idle[1] && qcfg.idle[2] && qcfg.idle[5], "IDLE of the set's queues");
  drain("function 3 beside the set", 60000);
  check(written[3] == 10, $sformatf("%0d of 10 completions of function 3", written[3]));
  /*verilator unroll_disable*/
  for (int q = 1; q <= 5; q++) begin
    if (q == 3 || q == 4) continue;
    written[q] = 0;
    ring_reset_queue(q);
    qcfg.enable[q] = 1'b1;
    submit(q, 4);
  end
  drain("queues after the set", 60000);
  check(written[1] == 4 && written[2] == 4 && written[5] == 4, $sformatf(
        "%0d, %0d and %0d of 4 completions after the set", written[1], written[2], written[5]));
  verdict(name);
  read_latency  = 20;
  write_latency = 12;
  end_delay_max = 30;
endtask

// FLR OF ONE FUNCTION AND A DISABLE OF ANOTHER IN ONE SET
// Function 1's ring restarts empty. Function 2 keeps its ring, its fetched
// jobs count as consumed, and the rest run once it is enabled again.
task automatic test_flr_and_disable_set();
  int head;
  int removed[$];

  reset_dut();
  hold_ends = 1'b1;
  setup_queue(1, 1, 4, 1, 4);
  setup_queue(2, 2, 4, 1, 4);
  setup_queue(3, 3, 4, 1, 4);
  submit(1, 6);
  submit(2, 7);
  submit(3, 3);
  wait_cycles(500);
  head = int'(qcfg.sq_head[2]);
  check(head == 4, $sformatf("%0d jobs of the capped queue fetched", head));
  qcfg.func_enable[1] = 1'b0;
  qcfg.func_enable[2] = 1'b0;
  reset_set((64'd1 << 1) | (64'd1 << 2), 64'd1 << 1, 20);
  check(qcfg.sq_head[1] == 0, "SQ head of the FLR function");
  check(int'(qcfg.sq_head[2]) == head, "SQ head changed by the disable in the set");
  check(qcfg.idle[1] && qcfg.idle[2], "IDLE after the set");

  /*verilator unroll_disable*/
  for (int n = 0; n < head; n++) removed.push_back(pending_cpl[2].pop_front().tag);
  while (pending_disp[2].size() != 0 && pending_disp[2][0] inside {removed}) begin
    void'(pending_disp[2].pop_front());
  end
  hold_ends = 1'b0;
  release_ends();
  wait_cycles(100);
  check(fetch_count[2] == head, "fetch while the function is disabled");
  qcfg.func_enable[1] = 1'b1;
  qcfg.func_enable[2] = 1'b1;
  fetch_banned[2] = 1'b0;
  written[1] = 0;
  ring_reset_queue(1);
  qcfg.enable[1] = 1'b1;
  submit(1, 2);
  drain("after the FLR and disable set");
  check(written[1] == 2 && written[2] == 3 && written[3] == 3, $sformatf(
        "%0d, %0d and %0d completions after the FLR and disable set", written[1], written[2],
        written[3]));
  verdict("qm_flr_and_disable_set");
endtask

// PF FLR RIGHT AFTER A VF SET
task automatic test_pf_after_vf_set();
  reset_dut();
  end_delay_max = 300;
  setup_queue(0, 0, 3, 1, 4);
  setup_queue(5, 7, 3, 1, 4);
  setup_queue(9, 63, 3, 1, 4);
  submit(0, 6);
  submit(5, 6);
  submit(9, 6);
  wait_cycles(400);
  reset_set((64'd1 << 7) | (64'd1 << 63), 64'd1 << 7, 30, 64'd1 << 63);
  reset_set('1, '1, 30);
  qcfg.func_enable[63] = 1'b1;
  wait_cycles(50);
  check(qcfg.idle == '1, "IDLE after a PF FLR behind a VF set");
  check(qcfg.sq_head[0] == 0 && qcfg.sq_head[5] == 0 && qcfg.sq_head[9] == 0,
        "SQ heads after a PF FLR behind a VF set");
  /*verilator unroll_disable*/
  for (int q = 0; q < NUM_QUEUES; q++) written[q] = 0;
  end_delay_max = 30;
  setup_queue(9, 63, 3, 1, 4);
  submit(9, 4);
  drain("queue after a PF FLR behind a VF set");
  check(written[9] == 4, "completions after a PF FLR behind a VF set");
  $display("qm: worst reset set acknowledge %0d cycles", worst_ack);
  verdict("qm_pf_after_vf_set");
endtask

// TAMPER WITH A DESCRIPTOR READ OUTSTANDING
// Both jobs of the queue are in flight from the fetch decision, so both end
// TAMPER with their descriptor tags and neither reaches the dispatcher.
task automatic test_tamper_in_fetch();
  int start_cycle;
  int dispatched_before;
  reset_dut();
  read_latency = 600;
  setup_queue(1, 1, 4, 1, 4);
  submit(1, 2);
  start_cycle = cycle;
  while (reads.size() == 0 && cycle - start_cycle < 2000) @(negedge clk);
  wait_cycles(50);
  check(reads.size() != 0, "descriptor read not outstanding");
  dispatched_before = dispatched_total;
  tamper = 1'b1;
  foreach (pending_cpl[1][i]) begin
    pending_cpl[1][i].status = STS_TAMPER;
    ended[pending_cpl[1][i].tag] = 1'b1;
  end
  pending_disp[1].delete();
  drain("jobs met by tamper in fetch");
  check(written[1] == 2, $sformatf("%0d of 2 completions after tamper", written[1]));
  check(dispatched_total == dispatched_before, "job met by tamper in fetch reached the dispatcher");
  tamper = 1'b0;
  read_latency = 20;
  submit(1, 3);
  drain("queue after tamper");
  check(written[1] == 5, $sformatf("%0d of 5 completions after tamper fell", written[1]));
  verdict("qm_tamper_in_fetch");
endtask

// TAMPER WITH A COMPLETION WAITING TO BE WRITTEN
// The writer holds one completion at its request, the other job has ended
// and waits. Neither status word has been taken, so both say TAMPER.
task automatic test_tamper_before_write();
  int taken_queue;
  int other_queue;
  reset_dut();
  write_ready_pct = 0;
  setup_queue(1, 1, 4, 1, 4);
  setup_queue(2, 2, 4, 1, 4);
  submit(1, 1);
  submit(2, 1);
  wait_cycles(600);
  check(running.size() == 0, "jobs still running before tamper");
  check(int'(dut.u_cpl.state) != 0, "no completion held at the writer");
  taken_queue = int'(dut.u_cpl.queue);
  other_queue = (taken_queue == 1) ? 2 : 1;
  @(negedge clk);
  tamper = 1'b1;
  foreach (pending_cpl[other_queue][i]) pending_cpl[other_queue][i].status = STS_TAMPER;
  foreach (pending_cpl[taken_queue][i]) pending_cpl[taken_queue][i].status = STS_TAMPER;
  wait_cycles(5);
  write_ready_pct = 70;
  drain("completions around tamper");
  check(written[1] == 1 && written[2] == 1, "completions around tamper");
  tamper = 1'b0;
  verdict("qm_tamper_before_write");
endtask

// TAMPER PULSE WHILE JOBS RUN
// The ends come after tamper has fallen and carry the dispatcher's own
// status. The jobs were in flight at the rise, so both say TAMPER.
task automatic test_tamper_running();
  int start_cycle;
  reset_dut();
  hold_ends = 1'b1;
  setup_queue(1, 1, 4, 1, 4);
  submit(1, 2);
  start_cycle = cycle;
  while (running.size() < 2 && cycle - start_cycle < 2000) @(negedge clk);
  check(running.size() == 2, "jobs not running before the tamper pulse");
  @(negedge clk);
  tamper = 1'b1;
  @(negedge clk);
  tamper = 1'b0;
  foreach (pending_cpl[1][i]) pending_cpl[1][i].status = STS_TAMPER;
  wait_cycles(5);
  hold_ends = 1'b0;
  release_ends();
  drain("ends after a tamper pulse");
  check(written[1] == 2, $sformatf("%0d of 2 completions after a tamper pulse", written[1]));
  verdict("qm_tamper_running");
endtask

// TAMPER RISE SWEPT OVER A JOB'S LIFE
// One job at a time, with tamper rising n cycles after its doorbell for
// every n until three rises come after the job has retired. Tamper stays
// high for 50 cycles. Each completion is checked against the tamper rule,
// and every stage of the job must have met a rise.
task automatic tamper_sweep_pass(input bit desc_error);
  int late;
  late = 0;
  /*verilator unroll_disable*/
  for (int n = 0; late < 3 && n < 400; n++) begin
    int written_before;
    written_before = written[1];
    sweep_entry = -1;
    submit(1, 1, desc_error ? host_tail[1] : -1);
    repeat (n) @(negedge clk);
    tamper = 1'b1;
    repeat (50) @(negedge clk);
    tamper = 1'b0;
    drain($sformatf("job with tamper %0d cycles after its doorbell", n), 5000);
    pending_disp[1].delete();
    check(written[1] == written_before + 1, $sformatf(
          "no completion with tamper %0d cycles after the doorbell", n));
    if (rise_stage == "after") late++;
  end
  check(late == 3, "sweep did not reach the end of the job");
endtask

task automatic test_tamper_sweep(input bit stalls, input bit desc_error, input string name);
  string required[$];
  string missing;
  int    pass;

  reset_dut();
  read_ready_pct  = 100;
  read_latency    = 3;
  read_jitter     = stalls ? 8 : 1;
  data_gap_pct    = 0;
  job_ready_pct   = stalls ? 50 : 100;
  end_delay_max   = stalls ? 6 : 1;
  write_ready_pct = stalls ? 50 : 100;
  write_latency   = 3;
  write_data_delay = 6;
  consume_pct     = 100;
  stage_count.delete();
  if (desc_error) begin
    required = '{"before", "decision", "queued", "fetch", "done", "write", "offered", "response",
                 "after"};
  end else begin
    required = '{"before", "decision", "queued", "fetch", "handover", "run", "run_end", "done",
                 "write", "offered", "response", "after"};
    if (stalls) required.push_back("dispatch_wait");
  end
  setup_queue(1, 1, 4, 1, 4);
  tamper_rule_on = 1'b1;

  // Random stalls may skip a stage, so the sweep is run again until each is met
  pass = 0;
  do begin
    tamper_sweep_pass(desc_error);
    pass++;
    missing = "";
    foreach (required[i]) if (!stage_count.exists(required[i])) missing = {missing, " ", required[i]};
  end while (missing != "" && pass < 6);
  check(missing == "", $sformatf("tamper never rose in stage%s", missing));
  foreach (stage_count[stage]) $display("qm: %s, tamper rose %0d times in stage %s", name,
                                        stage_count[stage], stage);

  tamper_rule_on  = 1'b0;
  read_ready_pct  = 70;
  read_latency    = 20;
  read_jitter     = 8;
  data_gap_pct    = 20;
  job_ready_pct   = 60;
  end_delay_max   = 30;
  write_ready_pct = 70;
  write_latency   = 12;
  write_data_delay = 0;
  consume_pct     = 30;
  verdict(name);
endtask

// A LONG JOB BESIDE THE SETS OF OTHER FUNCTIONS
// Function 1's first job runs for over 20,000 cycles. FLRs of four other
// functions form two sets while it runs, and a quick job fetched after
// them waits behind it in ring order. The set leaves function 1's job
// running, so its age still counts towards the bound of the job behind it.
task automatic test_long_job_beside_sets();
  int start_cycle;
  reset_dut();
  read_ready_pct  = 100;
  read_latency    = 3;
  data_gap_pct    = 0;
  job_ready_pct   = 100;
  end_delay_max   = 2;
  write_ready_pct = 100;
  write_latency   = 3;
  consume_pct     = 100;
  setup_queue(1, 1, 4, 1, 4);
  setup_queue(2, 2, 4, 1, 4);
  hold_ends = 1'b1;
  submit(1, 1);
  start_cycle = cycle;
  while (running.size() != 1 && cycle - start_cycle < 2000) @(negedge clk);
  check(running.size() == 1, "long job not running");
  hold_ends = 1'b0;
  submit(2, 2);
  reset_set((64'd1 << 3) | (64'd1 << 4), (64'd1 << 3) | (64'd1 << 4), 2);
  reset_set((64'd1 << 5) | (64'd1 << 6), (64'd1 << 5) | (64'd1 << 6), 2);
  submit(1, 2);
  wait_cycles(25000);
  check(written[1] == 0 && running.size() == 1, "long job or the jobs behind it not held");
  release_ends();
  drain("jobs behind the long job");
  check(written[1] == 3 && written[2] == 2, $sformatf(
        "%0d of 3 and %0d of 2 completions beside the sets", written[1], written[2]));
  read_ready_pct  = 70;
  read_latency    = 20;
  data_gap_pct    = 20;
  job_ready_pct   = 60;
  end_delay_max   = 30;
  write_ready_pct = 70;
  write_latency   = 12;
  consume_pct     = 30;
  verdict("qm_long_job_beside_sets");
endtask

// PF FLR DROPS EVERY FUNCTION
task automatic test_pf_flr();
  reset_dut();
  end_delay_max = 300;
  setup_queue(0, 0, 3, 1, 4);
  setup_queue(5, 7, 3, 1, 4);
  setup_queue(9, 63, 3, 1, 4);
  submit(0, 6);
  submit(5, 6);
  submit(9, 6);
  wait_cycles(400);
  function_reset(0, 1'b1, 1'b1, 30);
  wait_cycles(50);
  check(qcfg.idle == '1, "IDLE after a PF FLR");
  check(qcfg.sq_head[0] == 0 && qcfg.sq_head[5] == 0 && qcfg.sq_head[9] == 0,
        "SQ heads after a PF FLR");
  /*verilator unroll_disable*/
  for (int q = 0; q < NUM_QUEUES; q++) written[q] = 0;
  end_delay_max = 30;
  setup_queue(5, 7, 3, 1, 4);
  submit(5, 4);
  drain("queue after a PF FLR");
  check(written[5] == 4, "completions after a PF FLR");
  verdict("qm_pf_flr");
endtask

// FUNCTION DISABLE KEEPS THE RING STATE
task automatic test_func_disable();
  int head;
  int removed[$];

  reset_dut();
  hold_ends = 1'b1;
  setup_queue(1, 1, 4, 1, 4);
  setup_queue(2, 2, 4, 1, 4);
  submit(1, 7);
  submit(2, 3);
  wait_cycles(500);
  head = int'(qcfg.sq_head[1]);
  check(head == 4, $sformatf("%0d jobs of the capped queue fetched", head));
  qcfg.func_enable[1] = 1'b0;
  function_reset(1, 1'b0, 1'b0, 20);
  check(int'(qcfg.sq_head[1]) == head, "SQ head changed by a function disable");
  check(qcfg.idle[1], "IDLE after a function disable");

  // The fetched jobs are gone, the rest runs once the function is back
  /*verilator unroll_disable*/
  for (int n = 0; n < head; n++) removed.push_back(pending_cpl[1].pop_front().tag);
  while (pending_disp[1].size() != 0 && pending_disp[1][0] inside {removed}) begin
    void'(pending_disp[1].pop_front());
  end
  hold_ends = 1'b0;
  release_ends();
  wait_cycles(100);
  check(fetch_count[1] == head, "fetch while the function is disabled");
  qcfg.func_enable[1] = 1'b1;
  fetch_banned[1] = 1'b0;
  drain("after the function disable");
  check(written[1] == 3 && written[2] == 3, "completions after the function disable");
  verdict("qm_func_disable");
endtask

// DOORBELL ERROR AND QUEUE DISABLE WITH JOBS IN FLIGHT
task automatic test_stop_in_flight();
  reset_dut();
  hold_ends = 1'b1;
  setup_queue(0, 0, 3, 1, 2);
  setup_queue(1, 0, 3, 1, 3);
  submit(0, 5);
  submit(1, 5);
  while (running.size() != 5) @(negedge clk);

  // Doorbell error stops fetching, jobs in flight still complete
  @(negedge clk);
  qcfg.tail_error[0] = 1'b1;
  @(negedge clk);
  qcfg.tail_error[0] = 1'b0;
  qcfg.enable[1] = 1'b0;
  hold_ends = 1'b0;
  release_ends();
  while (!(qcfg.idle[0] && qcfg.idle[1]) && cycle < TIMEOUT_CYCLES) @(negedge clk);
  wait_cycles(300);
  check(qcfg.error[0] && !qcfg.cpl_error[0] && qcfg.dropped[0] == 0,
        "status after a doorbell error");
  check(written[0] == 2 && fetch_count[0] == 2, $sformatf(
        "doorbell error: %0d completions, %0d fetches", written[0], fetch_count[0]));
  check(written[1] == 3 && fetch_count[1] == 3, $sformatf(
        "disabled queue: %0d completions, %0d fetches", written[1], fetch_count[1]));
  check(!qcfg.error[1], "ERROR on a disabled queue");

  // Both queues restart from empty rings
  /*verilator unroll_disable*/
  for (int q = 0; q < 2; q++) begin
    written[q] = 0;
    ring_reset_queue(q);
    qcfg.enable[q] = 1'b1;
    submit(q, 3);
  end
  drain("after the doorbell error");
  check(!qcfg.error[0] && written[0] == 3 && written[1] == 3, "queues after the ring reset");
  verdict("qm_stop_in_flight");
endtask

// RANDOM BACKPRESSURE ON EVERY PORT
task automatic test_backpressure();
  int total;
  reset_dut();
  read_ready_pct  = 25;
  data_gap_pct    = 50;
  job_ready_pct   = 25;
  end_delay_max   = 300;
  write_ready_pct = 25;
  irq_ready_pct   = 15;
  consume_pct     = 10;
  /*verilator unroll_disable*/
  for (int q = 0; q < 8; q++) begin
    setup_queue(q * 7, q % 3, 2 + q % 4, 1 + q % 3, 1 + q % 5, q % 2 == 0);
  end
  /*verilator unroll_disable*/
  for (int round = 0; round < 5; round++) begin
    /*verilator unroll_disable*/
    for (int q = 0; q < 8; q++) submit(q * 7, 1 + (q + round) % 3);
  end
  drain("backpressure traffic", 100000);
  total = 0;
  /*verilator unroll_disable*/
  for (int q = 0; q < 8; q++) total += written[q*7];
  check(total == dispatched_total, $sformatf("%0d completions for %0d jobs", total, dispatched_total
        ));
  verdict("qm_backpressure");
  read_ready_pct  = 70;
  data_gap_pct    = 20;
  job_ready_pct   = 60;
  end_delay_max   = 30;
  write_ready_pct = 70;
  irq_ready_pct   = 50;
  consume_pct     = 30;
endtask

// BLOCK RESET IN MID-TRAFFIC
// rst_n falls with descriptor reads and completion writes outstanding. No
// request, job or interrupt is offered while it is low, and doorbells rung
// as it rises are fetched and completed from empty rings.
task automatic test_reset_mid();
  int start_cycle;
  reset_dut();
  read_latency  = 200;
  write_latency = 200;
  setup_queue(1, 1, 4, 1, 4);
  setup_queue(2, 2, 4, 1, 4);
  submit(1, 8);
  submit(2, 8);
  wait_cycles(400);
  check(reads.size() != 0 && write_rsp_wait.size() != 0, "nothing outstanding at rst_n");
  @(negedge clk);
  rst_n = 1'b0;
  repeat (4) begin
    @(negedge clk);
    check(!irq_valid && !desc_rd.req_valid && !cpl_wr.req_valid && !cpl_wr.data_valid &&
          !job.job_valid && !fnrst.ack, "request, job or interrupt during rst_n");
  end
  clear_config();
  reuse_barred.delete();
  excuse_next_write = 1'b0;
  excuse_next_read  = 1'b0;
  /*verilator unroll_disable*/
  for (int q = 0; q < NUM_QUEUES; q++) irq_pending_model[q] = 1'b0;
  read_latency  = 20;
  write_latency = 12;
  setup_queue(1, 1, 4, 1, 4);
  setup_queue(2, 2, 4, 1, 4);
  rst_n = 1'b1;
  submit(1, 5);
  submit(2, 5);
  start_cycle = cycle;
  while (!desc_rd.req_valid && cycle - start_cycle < 100) @(negedge clk);
  check(desc_rd.req_valid, "no fetch after rst_n");
  $display("qm: first descriptor request %0d cycles after the doorbells that followed rst_n",
           cycle - start_cycle);
  drain("traffic after rst_n");
  check(written[1] == 5 && written[2] == 5, $sformatf(
        "%0d and %0d of 5 completions after rst_n", written[1], written[2]));
  verdict("qm_reset_mid");
endtask

// COMPLETION AT ITS REQUEST WHEN ITS FLR STARTS TO WAIT
// Function 2's completion waits at the DMA when function 2's FLR arrives
// during function 1's set. It is not taken while the FLR waits and is
// abandoned when the next set serves it. Function 3 then completes every job.
task automatic test_cpl_reset_waits();
  int start_cycle;
  reset_dut();
  hold_ends = 1'b1;
  setup_queue(1, 1, 4, 1, 4);
  setup_queue(2, 2, 4, 1, 4);
  setup_queue(3, 3, 4, 1, 4);
  submit(1, 2);
  submit(2, 1);
  submit(3, 2);
  while (running.size() != 5) @(negedge clk);

  // Function 2's completion stops at its request
  write_ready_pct = 0;
  foreach (running[t]) begin
    if (running[t].func == 2) begin
      running[t].held = 1'b0;
      running[t].due  = cycle;
    end
  end
  start_cycle = cycle;
  while (!(cpl_wr.req_valid && cpl_wr.req_func == 2) && cycle - start_cycle < 200) @(negedge clk);
  check(cpl_wr.req_valid && cpl_wr.req_func == 2, "completion of function 2 not requested");

  // Function 2's FLR waits behind function 1's set, and the DMA turns ready
  fork
    function_reset(1, 1'b0, 1'b1, 100);
    begin
      wait_cycles(3);
      qcfg.func_enable[2] = 1'b0;
      reset_waiting[2] = 1'b1;
      write_ready_pct = 100;
    end
  join
  check(written[2] == 0, "completion of function 2 written while its FLR waited");
  reset_set(64'd1 << 2, 64'd1 << 2, 20);
  qcfg.func_enable[2] = 1'b1;
  check(written[2] == 0, "completion of function 2 after its set");
  write_ready_pct = 70;
  hold_ends = 1'b0;
  release_ends();
  /*verilator unroll_disable*/
  for (int q = 1; q <= 2; q++) begin
    written[q] = 0;
    ring_reset_queue(q);
    qcfg.enable[q] = 1'b1;
    submit(q, 3);
  end
  drain("queues after the waiting FLR");
  check(written[1] == 3 && written[2] == 3 && written[3] == 2, $sformatf(
        "%0d, %0d and %0d completions after the sets, expected 3, 3 and 2", written[1],
        written[2], written[3]));
  verdict("qm_cpl_reset_waits");
endtask

// COMPLETION KEPT OVER A DISABLE, THEN AN FLR THAT WAITS
// Function 2's completion has its CQ slot and waits at the DMA when a set
// disables function 2, so it is kept. Function 2's FLR then arrives during
// function 1's set. The kept completion is not taken while that FLR waits and
// is withdrawn when the next set serves it.
task automatic test_cpl_kept_then_flr();
  int start_cycle;
  reset_dut();
  hold_ends = 1'b1;
  setup_queue(1, 1, 4, 1, 4);
  setup_queue(2, 2, 4, 1, 4);
  setup_queue(3, 3, 4, 1, 4);
  submit(1, 2);
  submit(2, 1);
  submit(3, 2);
  while (running.size() != 5) @(negedge clk);

  write_ready_pct = 0;
  foreach (running[t]) begin
    if (running[t].func == 2) begin
      running[t].held = 1'b0;
      running[t].due  = cycle;
    end
  end
  start_cycle = cycle;
  while (!(cpl_wr.req_valid && cpl_wr.req_func == 2) && cycle - start_cycle < 200) @(negedge clk);
  check(cpl_wr.req_valid && cpl_wr.req_func == 2, "completion of function 2 not requested");

  // The disable set keeps the completion at its request
  reset_set(64'd1 << 2, '0, 20, 64'd1 << 2);
  check(written[2] == 0, "completion of function 2 written with the DMA not ready");
  wait_cycles(5);
  check(cpl_wr.req_valid && cpl_wr.req_func == 2, "kept completion of function 2 not requested");

  // Function 2's FLR waits behind function 1's set, and the DMA turns ready
  fork
    function_reset(1, 1'b0, 1'b1, 100);
    begin
      wait_cycles(3);
      reset_waiting[2] = 1'b1;
      write_ready_pct = 100;
    end
  join
  check(written[2] == 0, "kept completion of function 2 written while its FLR waited");
  reset_set(64'd1 << 2, 64'd1 << 2, 20);
  check(written[2] == 0, "kept completion of function 2 written after its FLR");
  qcfg.func_enable[2] = 1'b1;
  write_ready_pct = 70;
  hold_ends = 1'b0;
  release_ends();
  /*verilator unroll_disable*/
  for (int q = 1; q <= 2; q++) begin
    written[q] = 0;
    ring_reset_queue(q);
    qcfg.enable[q] = 1'b1;
    submit(q, 3);
  end
  drain("queues after the kept completion's FLR");
  check(written[1] == 3 && written[2] == 3 && written[3] == 2, $sformatf(
        "%0d, %0d and %0d completions after the sets, expected 3, 3 and 2", written[1],
        written[2], written[3]));
  verdict("qm_cpl_kept_then_flr");
endtask

// COMPLETION ABANDONED AS AN OLDER RESPONSE RETURNS
// Function 2's completion is abandoned by its FLR in the writer's queue,
// address low and address high steps, each time in the cycle in which the
// response of function 1's completion returns. The writer takes the response
// first, stays in its step for that cycle and retires the abandoned entry in
// the next one. Function 2's completion is never requested.
task automatic test_cpl_abandon_meets_response();
  string step_names[3] = '{"queue", "address low", "address high"};
  int watch_states[3] = '{1, 3, 4};  // writer state in the cycle the set rises
  int response_delays[3] = '{1, 0, 0};  // cycles from the rise to the abandon
  /*verilator unroll_disable*/
  for (int step = 0; step < 3; step++) begin
    int start_cycle;
    int abandon_state;
    reset_dut();
    hold_ends = 1'b1;
    write_rsp_hold = 1'b1;
    setup_queue(1, 1, 4, 1, 4);
    setup_queue(2, 2, 4, 1, 4);
    submit(1, 1);
    submit(2, 1);
    start_cycle = cycle;
    while (running.size() != 2 && cycle - start_cycle < 500) @(negedge clk);
    check(running.size() == 2, $sformatf("%s: jobs not dispatched", step_names[step]));

    // Function 1's completion is written and its response held
    foreach (running[t]) if (running[t].func == 1) running[t].held = 1'b0;
    start_cycle = cycle;
    while (write_rsp_wait.size() == 0 && cycle - start_cycle < 500) @(negedge clk);
    check(write_rsp_wait.size() == 1, $sformatf(
          "%s: function 1's completion not written", step_names[step]));

    foreach (running[t]) if (running[t].func == 2) running[t].held = 1'b0;
    start_cycle = cycle;
    while (int'(dut.u_cpl.state) != watch_states[step] && cycle - start_cycle < 500) @(negedge clk);
    check(int'(dut.u_cpl.state) == watch_states[step], $sformatf(
          "%s: function 2's completion not in the writer", step_names[step]));
    abandon_state = (step == 0) ? 2 : watch_states[step];
    fork
      reset_set(64'd1 << 2, 64'd1 << 2, 20, '0, 1'b1);
      begin
        repeat (response_delays[step]) @(negedge clk);
        cpl_wr.rsp_valid = 1'b1;
        cpl_wr.rsp_id    = AXI_ID_QM;
        cpl_wr.rsp_err   = 1'b0;
        check(int'(dut.u_cpl.state) == abandon_state, $sformatf(
              "%s: writer in state %0d as the response returns", step_names[step],
              int'(dut.u_cpl.state)));
        @(negedge clk);
        check(int'(dut.u_cpl.state) == abandon_state, $sformatf(
              "%s: writer left state %0d in the response cycle", step_names[step],
              abandon_state));
        @(negedge clk);
        check(int'(dut.u_cpl.state) == 0, $sformatf(
              "%s: abandoned completion not retired after the response", step_names[step]));
      end
    join
    check(write_rsp_wait.size() == 0, $sformatf(
          "%s: function 1's response not taken", step_names[step]));
    wait_cycles(20);
    check(writes_total == 1, $sformatf(
          "%s: %0d completion requests, only function 1's expected", step_names[step],
          writes_total));

    // Both queues go on after the FLR
    write_rsp_hold = 1'b0;
    hold_ends = 1'b0;
    ring_reset_queue(2);
    qcfg.enable[2] = 1'b1;
    submit(1, 2);
    submit(2, 2);
    drain($sformatf("queues after the abandon in the %s step", step_names[step]));
    check(written[1] == 3 && written[2] == 2, $sformatf(
          "%s: %0d and %0d completions, expected 3 and 2", step_names[step], written[1],
          written[2]));

    // The abandoned entry is free again, so all 16 jobs can be in flight at once
    hold_ends = 1'b1;
    setup_queue(3, 3, 4, 1, 4);
    setup_queue(4, 4, 4, 1, 4);
    /*verilator unroll_disable*/
    for (int q = 1; q <= 4; q++) submit(q, 4);
    start_cycle = cycle;
    while (running.size() != NUM_JOBS && cycle - start_cycle < 2000) @(negedge clk);
    check(running.size() == NUM_JOBS, $sformatf(
          "%s: %0d of %0d jobs in flight after the abandon", step_names[step], running.size(),
          NUM_JOBS));
    hold_ends = 1'b0;
    release_ends();
    drain($sformatf("full job table after the abandon in the %s step", step_names[step]));
  end
  verdict("qm_cpl_abandon_meets_response");
endtask

task automatic run_tests();
  int seed;
  if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
  test_basic();
  test_wrr();
  test_caps();
  test_out_of_order();
  test_full_ring();
  test_desc_error();
  test_cpl_error();
  test_stop_in_flight();
  test_flr(1'b0, "qm_flr");
  test_flr(1'b1, "qm_flr_voided_reads");
  test_flr_entry_reuse();
  test_pf_flr();
  test_flr_cpl_in_flight();
  test_tamper_in_fetch();
  test_tamper_before_write();
  test_tamper_running();
  test_tamper_sweep(1'b0, 1'b0, "qm_tamper_sweep");
  test_tamper_sweep(1'b1, 1'b0, "qm_tamper_sweep_stalls");
  test_tamper_sweep(1'b0, 1'b1, "qm_tamper_sweep_desc_error");
  test_func_disable();
  test_backpressure();
  test_cpl_held_behind_reset();
  test_cpl_reset_waits();
  test_cpl_kept_then_flr();
  test_cpl_abandon_meets_response();
  test_flr_set(1'b0, "qm_flr_set");
  test_flr_set(1'b1, "qm_flr_set_voided_reads");
  test_flr_and_disable_set();
  test_pf_after_vf_set();
  test_long_job_beside_sets();
  test_reset_mid();
endtask
