  // RESET MEETS DECODE AND QUEUE
  // Jobs of function 4 take every context but two. One more is handed over and
  // a job of function 3 right behind it, which passes decode and waits in the
  // queue while the stager fills the second to last context. A set for
  // function 3 then starts in each cycle of the job's life in turn, from the
  // cycle after its hand-over to the first cycle after it leaves the queue,
  // first as an FLR and then as a falling enable. A job of function 4 queued
  // behind it and the jobs in the contexts must end as usual. With one engine
  // no job comes before the last one, so the engine is idle while the job
  // waits. Reads return after one cycle to keep the wait, and the sweep, short.
  localparam logic [63:0] MEET_LONG = OPERAND_BASE + 64'h400;  // runs past the queue wait
  localparam logic [63:0] MEET_SHORT = OPERAND_BASE + 64'h440;
  localparam job_t MEET_TAG = job_t'(12);
  localparam job_t MEET_BESIDE = job_t'(13);
  localparam int unsigned MEET_LIMIT = 200;

  task automatic meet_submit(input job_t tag, input logic [63:0] operands);
    end_count[tag] = 0;
    put_field(RESULT_BASE + 64 * tag, '0);
    put_field(RESULT_BASE + 64 * tag + 32, '0);
    submit(tag, 4, sign_desc(operands, RESULT_BASE + 64 * tag, 1'b0, 0));
  endtask

  task automatic meet_expect_done(input job_t tag, input logic [63:0] operands, input string what);
    logic timed_out;
    wait_end(tag, timed_out);
    check(!timed_out, $sformatf("%s: job %0d never ended", what, tag));
    expect_status(end_status_of[tag], STS_SUCCESS, $sformatf("%s: job %0d", what, tag));
    check(end_count[tag] == 1, $sformatf("%s: job %0d ended %0d times", what, tag, end_count[tag]));
    check(get_field(RESULT_BASE + 64 * tag) == D_VALUE, $sformatf("%s: job %0d r", what, tag));
    check(get_field(RESULT_BASE + 64 * tag + 32) == get_field(operands), $sformatf("%s: job %0d s", what, tag));
  endtask

  task automatic meet_in_queue(output logic queued);
    queued = 1'b0;
    for (int i = 0; i < NUM_JOBS; i++) begin
      if (u_dispatch.u_queue.entry_used[i] && u_dispatch.u_queue.entry_job[i].tag == MEET_TAG) queued = 1'b1;
    end
  endtask

  task automatic case_reset_meets_decode();
    int fills;
    int cycles;
    int decode_offsets;
    int queue_offsets;
    logic past;
    begin_case();
    reset_all();
    rd_latency = 1;
    steady = 1'b1;
    fills = 2 * NUM_ENGINES - 1;
    put_field(MEET_LONG, e_with(8'h00, 8'd1));
    put_field(MEET_LONG + 32, D_VALUE);
    put_field(MEET_SHORT, E_VALUE);
    put_field(MEET_SHORT + 32, D_VALUE);
    put_field(DROP_RESULT, '0);
    put_field(DROP_RESULT + 32, '0);

    /*verilator unroll_disable*/
    for (int kind = 0; kind < 2; kind++) begin
      logic  flr;
      string reset_name;
      string what;
      flr = (kind == 0);
      reset_name = flr ? "FLR" : "disable";
      decode_offsets = 0;
      queue_offsets = 0;
      past = 1'b0;

      /*verilator unroll_disable*/
      for (int offset = 1; !past && offset <= MEET_LIMIT; offset++) begin
        longint start;
        string where;
        logic queued;
        what = $sformatf("%s %0d cycles after the hand-over", reset_name, offset);

        // Every context but two taken, the first job on each engine running
        /*verilator unroll_disable*/
        for (int j = 0; j < fills - 1; j++) meet_submit(job_t'(j), (j < NUM_ENGINES) ? MEET_LONG : MEET_SHORT);
        while (u_dispatch.u_decode.state.name() != "D_IDLE" || u_dispatch.head_valid
               || u_dispatch.u_stage.state.name() != "S_IDLE")
          @(posedge clk);

        // The last context, then the job of the set and one queued behind it
        meet_submit(job_t'(fills - 1), (fills - 1 < NUM_ENGINES) ? MEET_LONG : MEET_SHORT);
        end_count[MEET_TAG] = 0;
        end_count[MEET_BESIDE] = 0;
        put_field(RESULT_BASE + 64 * MEET_BESIDE, '0);
        put_field(RESULT_BASE + 64 * MEET_BESIDE + 32, '0);
        submit(MEET_TAG, 3, sign_desc(MEET_SHORT, DROP_RESULT, 1'b0, 0));
        fork
          submit(MEET_BESIDE, 4, sign_desc(MEET_SHORT, RESULT_BASE + 64 * MEET_BESIDE, 1'b0, 0));
        join_none

        // The set is first sampled at the edge after the falling edge reached here
        repeat (offset - 1) @(negedge clk);
        meet_in_queue(queued);
        if (u_dispatch.u_decode.state.name() != "D_IDLE" && u_dispatch.u_decode.tag == MEET_TAG) begin
          where = "decode";
          decode_offsets++;
        end else if (queued) begin
          where = "queue";
          queue_offsets++;
          if (NUM_ENGINES > 1) check(eng_busy_view == '1, $sformatf("%s: an engine idle while the job is queued", what));
        end else begin
          where = "staging";
          past  = 1'b1;
        end
        function_reset_now(3, flr, cycles);
        expect_set_ack($sformatf("%s, job in %s", what, where));

        /*verilator unroll_disable*/
        for (int j = 0; j < fills; j++) meet_expect_done(job_t'(j), (j < NUM_ENGINES) ? MEET_LONG : MEET_SHORT, what);
        meet_expect_done(MEET_BESIDE, MEET_SHORT, $sformatf("%s, queued behind", what));
        start = cycle;
        while (!(&u_dispatch.ctx_free) && cycle - start < 2000) @(posedge clk);
        check(&u_dispatch.ctx_free, $sformatf("%s: a context still held", what));
        check(end_count[MEET_TAG] == 0, $sformatf("%s: job of the set in %s ended %s", what, where,
                                                  end_status_of[MEET_TAG].name()));
        check(get_field(DROP_RESULT) == '0 && get_field(DROP_RESULT + 32) == '0, $sformatf(
              "%s: job of the set in %s wrote a result", what, where));
      end

      check(past, $sformatf("%s: job still queued %0d cycles after its hand-over", what, MEET_LIMIT));
      check(decode_offsets > 0 && queue_offsets > 0, $sformatf(
            "%s: set met the job in decode %0d times and in the queue %0d times", reset_name, decode_offsets,
            queue_offsets));
      $display("MEASURE dispatch_reset_meets_decode_offsets %s: decode %0d, queue %0d", reset_name, decode_offsets,
               queue_offsets);
    end
    steady = 1'b0;
    rd_latency = 12;
    end_case("dispatch_reset_meets_decode");
  endtask

  initial begin
    int turn;
    turn = case_index("reset_meets_decode");
    wait (case_turn == turn);
    case_reset_meets_decode();
    case_turn = -1;
  end
