  // ===========================================================================
  // FLOPS THAT HOLD A JOB'S WORDS
  // ===========================================================================
  localparam int unsigned LANE_COUNT = LANES;

  bit peek_lanes = 1'b0;
  int lane_nonzero[LANE_COUNT];

  // lane digit products, counted at one edge on request like the accumulator banks
  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_peek_lane
    always @(posedge clk) begin
      if (peek_lanes) begin
        lane_nonzero[lane] = 0;
        foreach (dut.g_lane[lane].u_lane.partial_q[term])
        if (dut.g_lane[lane].u_lane.partial_q[term] != '0) lane_nonzero[lane]++;
        foreach (dut.g_lane[lane].u_lane.mid_q[term])
        if (dut.g_lane[lane].u_lane.mid_q[term] != '0) lane_nonzero[lane]++;
      end
    end
  end

  // every flop of the data path that the clear must zero, RAM contents and outputs left out
  string flops_first = "";

  function automatic void note(inout int count, input bit hit, input string what);
    if (!hit) return;
    if (count == 0) flops_first = what;
    else if (count < 6) flops_first = {flops_first, ", ", what};
    count++;
  endfunction

  function automatic int nonzero_flops();
    int count = 0;

    // per-slot words and the stores' own registers
    foreach (dut.slot_c[slot]) begin
      note(count, (dut.slot_c[slot] != '0) || (dut.slot_m[slot] != '0) || (dut.slot_a[slot] != '0)
           || (dut.slot_b0[slot] != '0), "slot words");
      note(count, dut.slot_a_guard[slot] || dut.slot_b_guard[slot], "slot guard bits");
      note(count, dut.a_low[slot] != '0, "a_low");
    end
    note(count, dut.u_store.stream_data_q != '0, "store stream_data_q");
    note(count, dut.u_store.drain_hit_data_q != '0, "store drain_hit_data_q");
    foreach (dut.u_store.u_a_rows.valid_q[row])
    note(count, dut.u_store.u_a_rows.valid_q[row], "A valid bits");
    foreach (dut.u_store.u_b_rows.valid_q[row])
    note(count, dut.u_store.u_b_rows.valid_q[row], "B valid bits");

    // modulus cache
    foreach (dut.cache_q[row]) note(count, dut.cache_q[row] != '0, "cache_q");
    note(count, (dut.n_prime_q[0] != '0) || (dut.n_prime_q[1] != '0), "n_prime_q");
    note(count, dut.modc.rd_data != '0, "modc rd_data");

    // issue, lanes and accumulator window
    note(count, (dut.u_issue.issue_a_q != '0) || (dut.u_issue.issue_m_q != '0), "issue a and m");
    note(count, dut.u_issue.select_n_row_q != '0, "issue select_n_row_q");
    note(count, (dut.u_issue.address_q != '0) || (dut.u_issue.select_q != '0), "issue stages");
    foreach (dut.lane_x_q[lane])
    note(count, (dut.lane_x_q[lane] != '0) || (dut.lane_y_q[lane] != '0), "lane operands");
    // the words and guard bits of a beat record, its other fields being slot bookkeeping
    foreach (dut.beat_q[stage]) begin
      note(count, (dut.beat_q[stage].a_word != '0) || (dut.beat_q[stage].b_words != '0)
           || (dut.beat_q[stage].n_words != '0) || dut.beat_q[stage].a_guard
           || dut.beat_q[stage].b_guard, "beat records");
    end
    note(count, (dut.win_info.a_word != '0) || (dut.win_info.b_words != '0)
         || (dut.win_info.n_words != '0) || dut.win_info.a_guard || dut.win_info.b_guard,
         "window beat record");
    foreach (dut.win_sum[word])
    note(count, (dut.win_sum[word] != '0) || (dut.win_carry[word] != '0), "window");
    foreach (dut.u_acc.bypass_data_q[bank])
    note(count, dut.u_acc.bypass_data_q[bank] != '0, "accumulator bypass");

    // quotient path, a * c and preparation multipliers
    foreach (dut.quot_tag_q[stage]) note(count, dut.quot_tag_q[stage] != '0, "quot_tag_q");
    note(count, dut.a_word_q != '0, "a_word_q");
    note(count, dut.quotient != '0, "quotient");
    note(count, dut.a_times_c != '0, "a_times_c");
    note(count, (dut.u_quot.t0_q != '0) || (dut.u_quot.n_prime_q != '0)
         || (dut.u_quot.a_times_c_q != '0), "quotient stage 1");
    foreach (dut.u_quot.partial_q[term])
    note(count, dut.u_quot.partial_q[term] != '0, "quotient digit products");
    note(count, (dut.u_a_times_c.x_q != '0) || (dut.u_a_times_c.y_q != '0), "a * c operands");
    foreach (dut.u_a_times_c.partial_q[term])
    note(count, dut.u_a_times_c.partial_q[term] != '0, "a * c digit products");
    foreach (dut.u_prep.tag_q[stage]) note(count, dut.u_prep.tag_q[stage] != '0, "prep tag_q");
    note(count, (dut.u_prep.u_low.x_q != '0) || (dut.u_prep.u_low.y_q != '0), "prep operands");
    foreach (dut.u_prep.u_low.partial_q[term])
    note(count, dut.u_prep.u_low.partial_q[term] != '0, "prep digit products");

    // resolve pipe
    foreach (dut.u_resolve.r2_x[word]) begin
      note(count, (dut.u_resolve.r2_x[word] != '0) || (dut.u_resolve.r2_y[word] != '0),
           "resolve r2");
      note(count, dut.u_resolve.r3_sum[word] != '0, "resolve r3");
      // the second candidate is always the first plus one
      note(count, dut.u_resolve.r4_alt0[word] != '0, "resolve r4");
    end
    foreach (dut.u_resolve.buffer_q[word])
    note(count, dut.u_resolve.buffer_q[word] != '0, "resolve buffer_q");
    foreach (dut.u_resolve.row_data[half])
    note(count, dut.u_resolve.row_data[half] != '0, "resolve row_data");
    foreach (dut.u_resolve.modulus_hist_q[word])
    note(count, dut.u_resolve.modulus_hist_q[word] != '0, "resolve modulus_hist_q");
    note(count, (dut.u_resolve.prev_word_q != '0) || (dut.u_resolve.hi_prev_sum_q != '0)
         || (dut.u_resolve.hi_prev_carry_q != '0) || dut.u_resolve.nz_prev_q
         || (dut.u_resolve.q_q != '0), "resolve carries between beats");
    note(count, (dut.u_resolve.word_carry_q != '0) || dut.u_resolve.ripple_q, "resolve carries");

    // drain
    note(count, (dut.u_drain.data_q != '0) || (dut.u_drain.spare_q != '0), "drain rows");
    return count;
  endfunction

  // flops of one cycle, read at its falling edge, and the lanes at the rising edge that ends it
  task automatic count_flops(input longint when, output int count);
    do @(negedge clk); while (cycle < when);
    peek_lanes = 1'b1;
    count = nonzero_flops();
    @(negedge clk);
    peek_lanes = 1'b0;
    foreach (lane_nonzero[lane]) count += lane_nonzero[lane];
  endtask

  // ===========================================================================
  // ABORT DURING A DEPENDENT START
  // ===========================================================================
  // L is the lane cycle of the producer's last-iteration beat 0. The abort is raised in cycle
  // L + stream_abort_offset, and every flop is read in the first cycle after the clear. At four
  // or more lanes the consumer's beat 0 is streamed and selected at L + 8.
  bit     stream_abort_armed = 1'b0;
  int     stream_abort_offset;
  longint stream_lane;
  bit     stream_lane_seen;
  bit     stream_beat_seen;

  always @(posedge clk) begin
    if (stream_abort_armed) begin
      if (!stream_lane_seen && dut.issue_info.valid && dut.issue_info.first
          && dut.issue_info.last_iter) begin
        stream_lane_seen = 1'b1;
        stream_lane = cycle + 1;
      end
      if (stream_lane_seen && dut.issue_info.valid && dut.issue_info.stream) stream_beat_seen = 1'b1;
      if (stream_lane_seen && (cycle == stream_lane + stream_abort_offset - 1)) begin
        abort <= 1'b1;
        abort_fired = 1'b1;
        stream_abort_armed = 1'b0;
      end
    end
  end

  task automatic abort_in_stream(input int bits, input int offset);
    int    words = (bits + WORD_BITS - 1) / WORD_BITS;
    int    flops;
    int    guard = 0;
    string name = $sformatf("mmul-abort-start-%0d-at-%0d", bits, offset);
    rd_stall_pct = 0;
    wr_stall_pct = 0;
    fwd_stall_pct = 0;
    size_words = words;
    load_modulus(0, make_modulus(bits), words);
    setup_registers(words, 1'b0);
    abort_fired = 1'b0;
    stream_lane_seen = 1'b0;
    stream_beat_seen = 1'b0;
    stream_abort_offset = offset;
    stream_abort_armed = 1'b1;
    issue_product(MUL_AB, 0, 0, 7, 7, 3);
    issue_product(MUL_AB, 0, 0, 3, 3, 4);
    while (!abort_fired && (guard < 5000)) begin
      @(posedge clk);
      guard++;
    end
    stream_abort_armed = 1'b0;

    flops = -1;
    if (abort_fired) begin
      count_flops(stream_lane + offset + 1, flops);
      quiet_window = 1'b1;
      repeat (60) @(posedge clk);
      quiet_window = 1'b0;
    end

    if (!abort_fired) $display("TEST %s FAIL the producer's last iteration was never seen", name);
    else if ((LANES >= 8) && (offset > 8) && !stream_beat_seen)
      $display("TEST %s FAIL no streamed beat was selected before the abort", name);
    else if (flops != 0)
      $display("TEST %s FAIL %0d flops hold data in the cycle after the clear, first %s", name,
               flops, flops_first);
    else if (!idle || (quiet_violations != 0))
      $display("TEST %s FAIL unit busy or %0d events after the abort", name, quiet_violations);
    else
      $display("TEST %s PASS streamed beat %0s before the abort", name,
               stream_beat_seen ? "selected" : "not yet selected");
    quiet_violations = 0;
    abort_fired = 1'b0;
    foreach (records[index]) records[index].discarded = 1'b1;
    records.delete();
    for (int unsigned tag = 0; tag < TAGS; tag++) tag_owner[tag] = -1;
    $fflush();
    check_secrets({name, "-secrets"});
    rd_stall_pct  = 5;
    wr_stall_pct  = 20;
    fwd_stall_pct = 25;
  endtask

  // ===========================================================================
  // STREAMED GUARD WORD
  // ===========================================================================
  // last beats of a streamed iteration 0 whose B guard word is one
  int  stream_guard_ones = 0;
  int  stream_last_beats = 0;
  bit  stream_guard_watch = 1'b0;

  always @(posedge clk) begin
    if (stream_guard_watch && dut.issue_info.valid && dut.issue_info.stream
        && dut.issue_info.last) begin
      stream_last_beats++;
      if (dut.issue_info.b_guard) stream_guard_ones++;
    end
  end

  // ===========================================================================
  // START DISTANCE
  // ===========================================================================
  // D is counted per modulus entry from the lane cycle of a producer's last-iteration beat 0 to
  // that of its consumer's beat 0, both seen at the select stage.
  longint head_cycle        [2];
  longint distance_sum      [2];
  int     distance_count    [2];
  int     distance_max      [2];
  int     offset_first;
  bit     distance_watch = 1'b0;

  always @(posedge clk) begin
    int entry;
    int distance;
    if (distance_watch && dut.issue_info.valid && dut.issue_info.first) begin
      entry = int'(dut.issue_info.mod_entry);
      if ((dut.issue_info.iter == 0) && (head_cycle[entry] >= 0)) begin
        distance = int'(cycle - head_cycle[entry]);
        distance_sum[entry] += distance;
        distance_count[entry]++;
        if (distance > distance_max[entry]) distance_max[entry] = distance;
        head_cycle[entry] = -1;
      end
      if (dut.issue_info.last_iter) begin
        head_cycle[entry] = cycle;
        if ((entry == 1) && (head_cycle[0] >= 0) && (offset_first < 0))
          offset_first = int'(cycle - head_cycle[0]);
      end
    end
  end

  function automatic void reset_distances();
    for (int entry = 0; entry < 2; entry++) begin
      head_cycle[entry] = -1;
      distance_sum[entry] = 0;
      distance_count[entry] = 0;
      distance_max[entry] = 0;
    end
    offset_first = -1;
  endfunction

  // A measured figure with no target in the requirements is compared with the figure that the
  // multiplier note states for it, so that a change which makes it worse fails.
  function automatic void report_stated(input string name, input real measured, input real stated,
                                        input string unit_name);
    if (measured <= stated)
      $display("TEST %s PASS measured %0.2f %s, stated %0.2f", name, measured, unit_name, stated);
    else
      $display("TEST %s FAIL measured %0.2f %s, stated %0.2f", name, measured, unit_name, stated);
  endfunction

  // a lone chain: period between the first beats of consecutive products after the first
  task automatic measure_lone_chain(input int bits, input int count, input real stated);
    measure_chain(bits, count, 1'b0);
    if (chain_first.size() != count)
      $display("TEST mmul-figure-chain-%0d FAIL beat monitor saw %0d starts", bits,
               chain_first.size());
    else
      report_stated($sformatf("mmul-figure-chain-%0d", bits),
                    real'(chain_first[count-1] - chain_first[1]) / real'(count - 2), stated,
                    "cycles per product of a lone dependent chain");
  endtask

  // ===========================================================================
  // START BESIDE AN INDEPENDENT PRODUCT
  // ===========================================================================
  // An independent product whose beats run two cycles behind the producer's, an iteration or more
  // behind, becomes a candidate in the cycle the streamed start is picked. The start goes first
  // and the other beat a cycle later, which the pick-to-lane assertions of the checker watch.
  int start_contests = 0;
  bit contest_watch = 1'b0;

  always @(posedge clk) begin
    if (contest_watch && dut.prep_start && !dut.u_issue.continue_beat && dut.u_issue.pick_found
        && (dut.u_issue.pick_choice != dut.prep_slot))
      start_contests++;
  end

  task automatic chain_beside_product(input int bits);
    int    words = (bits + WORD_BITS - 1) / WORD_BITS;
    string name = $sformatf("mmul-start-beside-product-%0d", bits);
    rd_stall_pct = 0;
    wr_stall_pct = 0;
    fwd_stall_pct = 0;
    size_words = words;
    load_modulus(0, make_modulus(bits), words);
    setup_registers(words, 1'b0);
    start_contests = 0;
    contest_watch  = 1'b1;
    for (int delay = 0; delay < 16; delay++) begin
      issue_product(MUL_AB, 0, 0, 7, 7, 3);
      repeat (delay) @(posedge clk);
      issue_product(MUL_AB, 0, 0, 8, 9, 10);
      issue_product(MUL_AB, 0, 0, 3, 3, 4);
      wait_records();
    end
    contest_watch = 1'b0;
    check_records(name);
    if (start_contests == 0)
      $display("TEST %s-contest FAIL the start never met another candidate at its pick", name);
    else
      $display("TEST %s-contest PASS the start met another candidate %0d times", name,
               start_contests);
    rd_stall_pct  = 5;
    wr_stall_pct  = 20;
    fwd_stall_pct = 25;
  endtask
