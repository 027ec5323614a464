// Builds the job list, runs it double-buffered on both contexts and checks every job
class msl_engine_sign_test;
  virtual msl_engine_sign_if tb;
  virtual msl_eng_if eng;

  msl_engine_sign_driver driver;
  msl_engine_sign_monitor monitor;
  msl_engine_sign_scoreboard scoreboard;

  msl_engine_sign_job jobs[$];
  msl_engine_sign_job ctx_job[NUM_CTX];
  p256_t order;
  longint unsigned abort_cycle;
  bit timed_out;

  function new(input virtual msl_engine_sign_if tb, input virtual msl_eng_if eng);
    this.tb = tb;
    this.eng = eng;
    driver = new(tb, eng);
    monitor = new(tb, eng);
    scoreboard = new();
    timed_out = 0;
    foreach (ctx_job[c]) ctx_job[c] = null;
  endfunction

  // RANDOM VALUES
  function p256_t random_value();
    p256_t value;
    for (int w = 0; w < 8; w++) value[32*w+:32] = $urandom();
    return value;
  endfunction

  function p256_t random_scalar();
    return p256_t'(random_value() % (order - 1)) + 1;
  endfunction

  function longint unsigned random_word();
    return {$urandom(), $urandom()};
  endfunction

  // CASE FILE VALUES
  // Accepts rand, ones, n, n+hex, n-hex and plain hex.
  function bit parse_value(input string token, output p256_t value);
    p256_t offset;
    if (token == "rand") begin
      value = random_value();
      return 1;
    end
    if (token == "ones") begin
      value = '1;
      return 1;
    end
    if (token == "n") begin
      value = order;
      return 1;
    end
    if (token.len() > 2 && token[0] == "n") begin
      if ($sscanf(token.substr(2, token.len() - 1), "%h", offset) != 1) return 0;
      if (token[1] == "+") value = order + offset;
      else if (token[1] == "-") value = order - offset;
      else return 0;
      return 1;
    end
    return $sscanf(token, "%h", value) == 1;
  endfunction

  // Seed words w0..w4 holding (k - 1) + m*(n - 1)
  function void set_seed(input msl_engine_sign_job job, input p256_t k, input string multiple);
    logic [SEED_BITS-1:0] seed;
    logic [SEED_BITS-1:0] factor;
    if (multiple == "max") factor = ({SEED_BITS{1'b1}} - SEED_BITS'(k - 1)) / SEED_BITS'(order - 1);
    else if (multiple == "rand") factor = SEED_BITS'(random_word());
    else factor = '0;
    seed = SEED_BITS'(k - 1) + factor * SEED_BITS'(order - 1);
    for (int w = 0; w < P256_SEED_WORDS; w++) job.entropy[w] = seed[64*w+:64];
    job.intended_k = k;
    job.check_k = 1;
  endfunction

  function string read_cases(input string path);
    int fd;
    string line;
    string name;
    string tokens[5];
    p256_t value;
    p256_t r;
    p256_t s;
    msl_engine_sign_job job;

    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(
              line, "%s %s %s %s %s %s", name, tokens[0], tokens[1], tokens[2], tokens[3], tokens[4]
          ) != 6) begin
        $fclose(fd);
        return {"unparsed line: ", line};
      end
      job = new(name, name == "zero_s" ? "p256_sign_zero_result" : "p256_sign_edges");

      // d
      if (tokens[0] == "rand") job.d = random_scalar();
      else if (!parse_value(tokens[0], job.d)) return {"bad d in ", line};

      // k through the seed words
      if (tokens[1] == "seed_ones") begin
        for (int w = 0; w < P256_SEED_WORDS; w++) job.entropy[w] = '1;
      end else begin
        if (tokens[1] == "rand") value = random_scalar();
        else if (!parse_value(tokens[1], value)) return {"bad k in ", line};
        if (value == 0 || value >= order) return {"k out of range in ", line};
        set_seed(job, value, tokens[2]);
      end

      // blinding word
      if (!parse_value(tokens[3], value)) return {"bad w5 in ", line};
      job.entropy[SIGN_ENTROPY_WORDS-1] = value[63:0];

      // e, or the value that makes s zero
      if (tokens[4] == "zero_s") begin
        if (!job.check_k) return {"zero_s needs a chosen k in ", line};
        if (p256_sign(job.d, 0, job.intended_k, r, s) != 0) return "reference sign failed";
        job.e = p256_t'((512'(order) - (512'(r) * 512'(job.d)) % 512'(order)) % 512'(order));
      end else if (!parse_value(tokens[4], job.e)) begin
        return {"bad e in ", line};
      end
      jobs.push_back(job);
    end
    $fclose(fd);
    return "";
  endfunction

  // JOB LIST
  function string build_jobs(input string case_path, input int random_jobs);
    msl_engine_sign_job job;
    string reason;

    if (p256_order(order) != 0) return "reference library gives no group order";
    for (int i = 0; i < random_jobs; i++) begin
      job   = new($sformatf("random_%0d", i), "p256_sign_random");
      job.d = random_scalar();
      job.e = random_value();
      foreach (job.entropy[w]) job.entropy[w] = random_word();
      jobs.push_back(job);
    end

    reason = read_cases(case_path);
    if (reason != "") return reason;

    // Aborts early, halfway and just before the end, then jobs on both contexts after them
    for (int point = ABORT_EARLY; point <= ABORT_LATE; point++) begin
      abort_point_e abort_point = abort_point_e'(point);
      job   = new(abort_point.name().tolower(), "p256_sign_abort");
      job.d = random_scalar();
      job.e = random_value();
      foreach (job.entropy[w]) job.entropy[w] = random_word();
      job.abort_point = abort_point;
      jobs.push_back(job);
    end
    for (int i = 0; i < NUM_CTX; i++) begin
      job   = new($sformatf("after_abort_%0d", i), "p256_sign_abort");
      job.d = random_scalar();
      job.e = random_value();
      foreach (job.entropy[w]) job.entropy[w] = random_word();
      jobs.push_back(job);
    end

    foreach (jobs[j]) begin
      reason = jobs[j].predict();
      if (reason != "") return {jobs[j].name, ": ", reason};
    end
    return "";
  endfunction

  // CONTEXT PREPARATION
  // Zeroize, check the whole context reads zero, stage, read the staged words back, launch.
  task prepare(input int ctx, input msl_engine_sign_job job);
    int cycles;
    words_q words;
    int first_bad;

    driver.zeroize(ctx, cycles);
    if (cycles < 0) begin
      scoreboard.fail("p256_sign_context", $sformatf("no zeroize_done for context %0d", ctx));
    end else begin
      scoreboard.zeroize_cycles.push_back(cycles);
      scoreboard.expect_true("p256_sign_context", cycles <= ZEROIZE_LIMIT, $sformatf(
                             "zeroize of context %0d took %0d cycles", ctx, cycles));
    end

    driver.read_words(ctx, '0, CTX_WORDS, words);
    first_bad = -1;
    foreach (words[w]) begin
      if (words[w] !== 64'h0 && first_bad < 0) first_bad = w;
    end
    scoreboard.expect_true("p256_sign_context", first_bad < 0, $sformatf(
                           "context %0d word %0d reads %h after zeroize",
                           ctx,
                           first_bad,
                           first_bad < 0 ? 64'h0 : words[first_bad]
                           ));

    driver.stage(ctx, job);
    check_readback(ctx, EC_IN_BASE, msl_engine_sign_driver::field_words(job.e), "e");
    check_readback(ctx, EC_KEY_BASE, msl_engine_sign_driver::field_words(job.d), "d");
    check_readback(ctx, EC_ENT_BASE, msl_engine_sign_driver::entropy_list(job), "entropy");

    job.ctx = ctx;
    ctx_job[ctx] = job;
    driver.launch(ctx);
  endtask

  task check_readback(input int ctx, input ctx_addr_t addr, input words_q expected,
                      input string field);
    words_q words;
    int first_bad = -1;
    driver.read_words(ctx, addr, expected.size(), words);
    foreach (expected[w]) begin
      if (words[w] !== expected[w] && first_bad < 0) first_bad = w;
    end
    scoreboard.expect_true("p256_sign_context", first_bad < 0, $sformatf(
                           "%s staged in context %0d: word %0d reads %h, written %h",
                           field,
                           ctx,
                           int'(addr) + first_bad,
                           first_bad < 0 ? 64'h0 : words[first_bad],
                           first_bad < 0 ? 64'h0 : expected[first_bad]
                           ));
  endtask

  // ABORT AND START TRACKING
  task watch_starts();
    msl_engine_sign_event start_event;
    msl_engine_sign_job job;
    longint unsigned delay;
    forever begin
      monitor.starts.get(start_event);
      job = ctx_job[start_event.ctx];
      if (job == null) continue;
      job.start_cycle = start_event.cycle;
      if (job.abort_point == ABORT_NONE) continue;
      delay = abort_delay(job.abort_point);
      while (tb.cycle < start_event.cycle + delay) @(negedge tb.clk);
      monitor.abort_pending = 1;
      abort_cycle = tb.cycle;
      $display("NOTE abort of %s at cycle %0d, %0d cycles after its start", job.name, abort_cycle,
               abort_cycle - start_event.cycle);
      driver.pulse_abort();
    end
  endtask

  // Early, halfway, or a few cycles before the end of a program of the measured length
  function longint unsigned abort_delay(input abort_point_e point);
    longint unsigned length = scoreboard.timed_cycles.size() > 0 ?
        scoreboard.timed_cycles.min()[0] : ABORT_DEFAULT_LENGTH;
    case (point)
      ABORT_EARLY: return ABORT_EARLY_CYCLES;
      ABORT_HALFWAY: return length / 2;
      default: return length > ABORT_LATE_MARGIN ? length - ABORT_LATE_MARGIN : 1;
    endcase
  endfunction

  // MAIN LOOP
  task wait_done(output msl_engine_sign_event done_event);
    longint unsigned since = tb.cycle;
    done_event = null;
    while (monitor.dones.try_get(
        done_event
    ) == 0) begin
      if (tb.cycle - since > JOB_TIMEOUT) return;
      @(negedge tb.clk);
    end
  endtask

  task run_jobs();
    msl_engine_sign_event done_event;
    msl_engine_sign_job job;
    words_q out;
    int next = 0;
    int outstanding = 0;

    for (int c = 0; c < NUM_CTX && next < jobs.size(); c++) begin
      prepare(c, jobs[next]);
      next++;
      outstanding++;
    end

    while (outstanding > 0) begin
      wait_done(done_event);
      if (done_event == null) begin
        timed_out = 1;
        scoreboard.fail("p256_sign_control", $sformatf(
                        "no done within %0d cycles, %0d jobs left", JOB_TIMEOUT, outstanding));
        return;
      end
      job = ctx_job[done_event.ctx];
      ctx_job[done_event.ctx] = null;
      outstanding--;
      if (job == null) begin
        scoreboard.fail("p256_sign_control", $sformatf("done on idle context %0d", done_event.ctx));
        continue;
      end
      job.status = done_event.status;
      job.done_cycle = done_event.cycle;
      if (job.abort_point != ABORT_NONE) begin
        scoreboard.abort_latency.push_back(done_event.cycle - abort_cycle);
        scoreboard.expect_true(
            "p256_sign_abort", done_event.cycle - abort_cycle <= ABORT_LIMIT, $sformatf(
            "%s: done %0d cycles after abort", job.name, done_event.cycle - abort_cycle));
      end

      driver.read_words(done_event.ctx, EC_OUT_BASE, EC_FIELD_STRIDE + FIELD_WORDS + 1, out);
      scoreboard.check_job(job, out);

      if (next < jobs.size()) begin
        prepare(done_event.ctx, jobs[next]);
        next++;
        outstanding++;
      end
    end
  endtask

  // Context use and restart after done
  function void check_double_buffer();
    foreach (monitor.starts_per_ctx[c])
    scoreboard.expect_true("p256_sign_double_buffer", monitor.starts_per_ctx[c] > 0, $sformatf(
                           "no job started on context %0d", c));
    scoreboard.expect_true("p256_sign_double_buffer", driver.writes_while_busy > 0,
                           "no staging write while a program ran");
    scoreboard.expect_true("p256_sign_double_buffer", monitor.restarts > 0,
                           "no start found a context ready at done");
    scoreboard.expect_true("p256_sign_double_buffer", monitor.restart_gap_max <= RESTART_GAP_LIMIT,
                           $sformatf(
                           "next context started %0d cycles after done", monitor.restart_gap_max));
    $display("FIGURE p256_sign_restart_gap_max %0d", monitor.restart_gap_max);
  endfunction

  function void check_monitor();
    if (monitor.control_errors == 0) scoreboard.pass("p256_sign_control");
    else scoreboard.fail("p256_sign_control", monitor.control_first);
    if (!monitor.remaining_known) begin
      scoreboard.fail("p256_sign_remaining", "no program ran long enough to read remaining");
    end else begin
      if (monitor.remaining_errors == 0) scoreboard.pass("p256_sign_remaining");
      else scoreboard.fail("p256_sign_remaining", monitor.remaining_first);
      // remaining one cycle after start should be the rest of a program of fixed length
      if (scoreboard.timed_cycles.size() > 0) begin
        longint unsigned length = scoreboard.timed_cycles.max() [0];
        longint unsigned predicted = monitor.remaining_at_start + 1;
        scoreboard.expect_true(
            "p256_sign_remaining",
            predicted + REMAINING_SLACK >= length && length + REMAINING_SLACK >= predicted,
            $sformatf(
            "remaining %0d after start for a %0d-cycle program", monitor.remaining_at_start, length
            ));
      end
      $display("FIGURE p256_sign_remaining_after_start %0d", monitor.remaining_at_start);
    end
  endfunction

  task run(input string case_path, input string signature_path, input string job_path,
           input int random_jobs);
    string reason;

    reason = build_jobs(case_path, random_jobs);
    if (reason != "") begin
      scoreboard.fail("p256_sign_control", {"bench setup: ", reason});
      scoreboard.report();
      return;
    end
    if (!scoreboard.open_signatures(signature_path))
      scoreboard.fail("p256_sign_control", {"cannot write ", signature_path});
    if (!scoreboard.open_job_log(job_path))
      scoreboard.fail("p256_sign_control", {"cannot write ", job_path});

    driver.reset();
    fork
      monitor.run();
      watch_starts();
    join_none

    run_jobs();
    if (!timed_out) repeat (IDLE_CHECK_CYCLES) @(negedge tb.clk);

    scoreboard.check_timing();
    check_double_buffer();
    check_monitor();
    $display("FIGURE p256_sign_jobs %0d", jobs.size());
    $display("FIGURE p256_sign_signatures_written %0d", scoreboard.signatures);
    scoreboard.report();
  endtask
endclass
