  // RESET SETS
  localparam int unsigned SET_BOUND = 1000;
  localparam int unsigned NUM_CONTEXTS = NUM_ENGINES * NUM_CTX;
  localparam func_t SET_FIRST = func_t'(3);
  localparam func_t SET_SECOND = func_t'(5);
  localparam logic [NUM_FUNCS-1:0] SET_BOTH = (NUM_FUNCS'(1) << SET_FIRST) | (NUM_FUNCS'(1) << SET_SECOND);

  // Jobs of the set write to DROP_RESULT, which must stay zero
  task automatic set_submit(input job_t tag, input func_t func);
    end_count[tag] = 0;
    put_field(RESULT_BASE + 64 * tag, '0);
    put_field(RESULT_BASE + 64 * tag + 32, '0);
    submit(tag, func, sign_desc(OPERAND_BASE, SET_BOTH[func] ? DROP_RESULT : RESULT_BASE + 64 * tag, 1'b0, 0));
  endtask

  task automatic expect_set_ack(input string what);
    check(dispatch_ack_cycles >= 0 && dispatch_ack_cycles <= SET_BOUND, $sformatf(
          "%s: dispatcher acked after %0d cycles", what, dispatch_ack_cycles));
    check(key_ack_cycles >= 0 && key_ack_cycles <= SET_BOUND, $sformatf(
          "%s: key store acked after %0d cycles", what, key_ack_cycles));
  endtask

  // Tags of the jobs of functions 3 and 5 in case_flr_sets
  function automatic logic set_job(input int j);
    /*verilator no_inline_task*/
    return (j == 0) || (j == NUM_ENGINES) || (j == 2 * NUM_ENGINES)
        || ((NUM_ENGINES > 1) && ((j == 1) || (j == NUM_ENGINES + 1)));
  endfunction

  // TWO FUNCTIONS IN ONE SET
  // Jobs of functions 3 and 5 run on two engines, two more wait staged on
  // the same engines the other way round, and one of function 3 is queued,
  // among jobs of function 4. In the second round function 5 is disabled
  // rather than reset. A job of function 3 offered in the first cycle after
  // the set must run as usual.
  task automatic case_flr_sets();
    int cycles;
    int worst;
    logic [NUM_CONTEXTS-1:0] held;
    logic [NUM_ENGINES-1:0] running_on;
    logic [NUM_ENGINES-1:0] staged_on;
    job_t after;
    begin_case();
    worst = 0;
    /*verilator unroll_disable*/
    for (int round = 0; round < 2; round++) begin
      reset_all();
      put_field(OPERAND_BASE, e_with(8'h00, 8'd40));
      put_field(OPERAND_BASE + 32, D_VALUE);
      put_field(DROP_RESULT, '0);
      put_field(DROP_RESULT + 32, '0);

      // Running, then staged behind them, then queued
      /*verilator unroll_disable*/
      for (int j = 0; j < NUM_ENGINES; j++) set_submit(job_t'(j), (j == 0) ? SET_FIRST : (j == 1) ? SET_SECOND : 4);
      wait_cycles(800);
      /*verilator unroll_disable*/
      for (int j = 0; j < NUM_ENGINES; j++)
      set_submit(job_t'(NUM_ENGINES + j), (j == 0) ? SET_SECOND : (j == 1) ? SET_FIRST : 4);
      set_submit(job_t'(2 * NUM_ENGINES), SET_FIRST);
      set_submit(job_t'(2 * NUM_ENGINES + 1), 4);
      wait_cycles(800);

      held = '0;
      running_on = '0;
      staged_on = '0;
      /*verilator unroll_disable*/
      for (int i = 0; i < NUM_CONTEXTS; i++) begin
        if (!u_dispatch.ctx_free[i] && SET_BOTH[u_dispatch.ctx_job[i].func]) begin
          held[i] = 1'b1;
          if (u_dispatch.ctx_running[i]) running_on[i/NUM_CTX] = 1'b1;
          if (u_dispatch.ctx_ready[i]) staged_on[i/NUM_CTX] = 1'b1;
        end
      end
      check(u_dispatch.ctx_free == '0, "a context free before the set");
      check($countones(running_on) == ((NUM_ENGINES > 1) ? 2 : 1), $sformatf(
            "jobs of the set running on engines %b", running_on));
      check($countones(staged_on) == ((NUM_ENGINES > 1) ? 2 : 1), $sformatf(
            "jobs of the set staged on engines %b", staged_on));

      function_reset_set(SET_BOTH, (round == 0) ? SET_BOTH : (NUM_FUNCS'(1) << SET_FIRST), 1'b0, cycles);
      expect_set_ack($sformatf("two functions, round %0d", round));
      if (dispatch_ack_cycles > worst) worst = dispatch_ack_cycles;
      /*verilator unroll_disable*/
      for (int i = 0; i < NUM_CONTEXTS; i++)
      if (held[i]) check(ctx_zeroed[i/NUM_CTX][i%NUM_CTX], $sformatf("context %0d of the set not cleared", i));

      // First cycle after the set
      after = job_t'(2 * NUM_ENGINES + 2);
      end_count[after] = 0;
      put_field(RESULT_BASE + 64 * after, '0);
      put_field(RESULT_BASE + 64 * after + 32, '0);
      submit_now(after, SET_FIRST, sign_desc(OPERAND_BASE, RESULT_BASE + 64 * after, 1'b0, 0));

      /*verilator unroll_disable*/
      for (int j = 0; j < 2 * NUM_ENGINES + 2; j++) if (!set_job(j)) flr_expect_done(job_t'(j));
      flr_expect_done(after);
      /*verilator unroll_disable*/
      for (int j = 0; j < 2 * NUM_ENGINES + 2; j++)
      if (set_job(j)) check(end_count[j] == 0, $sformatf("job %0d of the set ended", j));
      check(get_field(DROP_RESULT) == '0 && get_field(DROP_RESULT + 32) == '0, "a job of the set wrote a result");
    end
    $display("MEASURE dispatch_flr_set_two_functions_cycles %0d (running and staged on %0d engines, queued)", worst,
             NUM_ENGINES);
    end_case("dispatch_flr_sets");
  endtask

  // EVERY FUNCTION, EVERY PART BUSY, SLOW MEMORY
  // A PF FLR meets jobs running on every engine, staged behind them, one
  // staging with its reads outstanding, one unloading with its write data
  // held, and two queued. The memory keeps each voided read ID busy and the
  // write data waiting for slow_memory cycles (600 unless +slow_memory= is given).
  task automatic case_flr_set_worst();
    int cycles;
    int slow_memory;
    longint start;
    begin_case();
    if (!$value$plusargs("slow_memory=%d", slow_memory)) slow_memory = 600;
    reset_all();
    put_field(OPERAND_BASE, e_with(8'h00, 8'd40));
    put_field(OPERAND_BASE + 32, D_VALUE);
    put_field(OPERAND_BASE + 64, e_with(8'h00, 8'd4));
    put_field(OPERAND_BASE + 96, D_VALUE);
    void_tail = slow_memory;

    @(negedge clk);
    wr_stall = 1'b1;
    /*verilator unroll_disable*/
    for (int j = 0; j < 2 * NUM_ENGINES + 2; j++) end_count[j] = 0;
    submit(0, 4, sign_desc(OPERAND_BASE + 64, RESULT_BASE, 1'b0, 0));
    /*verilator unroll_disable*/
    for (int j = 1; j < NUM_ENGINES; j++)
    submit(job_t'(j), func_t'(4 + j % 3), sign_desc(OPERAND_BASE, RESULT_BASE + 64 * j, 1'b0, 0));
    wait_cycles(300);
    /*verilator unroll_disable*/
    for (int j = NUM_ENGINES; j < 2 * NUM_ENGINES - 1; j++)
    submit(job_t'(j), func_t'(4 + j % 3), sign_desc(OPERAND_BASE, RESULT_BASE + 64 * j, 1'b0, 0));
    wait_cycles(300);
    rd_latency = 100_000;
    /*verilator unroll_disable*/
    for (int j = 2 * NUM_ENGINES - 1; j < 2 * NUM_ENGINES + 2; j++)
    submit(job_t'(j), func_t'(4 + j % 3), sign_desc(OPERAND_BASE, RESULT_BASE + 64 * j, 1'b0, 0));

    start = cycle;
    while (!(u_dispatch.u_unload.state.name() == "U_DATA" && u_dispatch.u_stage.state.name() == "S_READ")
           && cycle - start < 5000)
    @(posedge clk);
    check(u_dispatch.u_unload.state.name() == "U_DATA", "no unload waiting on its write data");
    check(u_dispatch.u_stage.state.name() == "S_READ", "no staging waiting on its reads");
    check(u_dispatch.ctx_free == '0, "a context free before the PF FLR");
    if (NUM_ENGINES > 1) check(eng_busy_view == '1, "not every engine running before the PF FLR");

    fork
      begin
        wait_cycles(slow_memory);
        @(negedge clk);
        wr_stall = 1'b0;
      end
    join_none
    function_reset_set('1, '1, 1'b1, cycles);
    rd_latency = 12;
    expect_set_ack("every function with every part busy");
    check(dispatch_ack_cycles >= slow_memory, $sformatf(
          "ack after %0d cycles, before the held write data was taken", dispatch_ack_cycles));
    check(u_dispatch.ctx_free == '1 && ctx_zeroed == '1, "context not cleared by the PF FLR");
    $display("MEASURE dispatch_flr_set_worst_cycles %0d (PF FLR, every engine, staged, staging and unloading, memory held %0d)",
             dispatch_ack_cycles, slow_memory);

    // First cycle after the set
    put_field(RESULT_BASE + 64 * 14, '0);
    put_field(RESULT_BASE + 64 * 14 + 32, '0);
    end_count[14] = 0;
    submit_now(14, 4, sign_desc(OPERAND_BASE, RESULT_BASE + 64 * 14, 1'b0, 0));
    flr_expect_done(14);
    /*verilator unroll_disable*/
    for (int j = 0; j < 2 * NUM_ENGINES + 2; j++)
    check(end_count[j] == 0, $sformatf("job %0d ended after the PF FLR", j));
    void_tail = 40;
    end_case("dispatch_flr_set_worst");
  endtask

  // RSA KEY_LOAD AGAINST SETS
  // One set resets the target function with others, and one resets another
  // function while the target is only disabled, which leaves the load alone.
  task automatic case_rsa_load_sets();
    begin_case();
    reset_all();
    /*verilator unroll_disable*/
    for (int k = 0; k < 2; k++) begin
      /*verilator unroll_disable*/
      for (int c = 0; c < 2; c++) begin
        rsa_load_stopped(job_t'(8 * c), 8'h04, slot_t'(2 * k + c), 1'(c), (k == 0) ? STOP_TARGET_SET : STOP_TARGET_DISABLED,
                         $sformatf("RSA KEY_LOAD, %s during the %s", (k == 0) ? "set with its target" : "set disabling its target",
                                   c ? "slot write" : "program"));
      end
    end
    end_case("dispatch_rsa_load_sets");
  endtask

  // SLOTS AGAINST SETS
  // Slots owned by the FLR functions of a set are zeroized and the others
  // kept, a load whose target mask meets those functions is cancelled, and a
  // load for a disabled function only runs on.
  task automatic expect_slots(input logic [NUM_SLOTS-1:0] want, input string what);
    check(key.slot_valid == want, $sformatf("%s: slots %h valid, expected %h", what, key.slot_valid, want));
  endtask

  task automatic case_key_sets();
    status_e st;
    logic timed_out;
    int cycles;
    logic [63:0] owners[6] = '{64'h8, 64'h20, 64'h28, 64'h200, 64'h2, 64'h208};
    begin_case();
    reset_all();
    put_field(OPERAND_BASE + 32, D_VALUE);
    /*verilator unroll_disable*/
    for (int s = 0; s < 6; s++) begin
      run_load(job_t'(s), OPERAND_BASE + 32, slot_t'(s), owners[s], st);
      expect_status(st, STS_SUCCESS, $sformatf("load slot %0d", s));
    end

    // FLR of 3 and 5, disable of 9
    function_reset_set(64'h228, 64'h28, 1'b0, cycles);
    expect_set_ack("FLR of 3 and 5, disable of 9");
    check(key_ack_cycles <= 512, $sformatf("slots of the set zeroized in %0d cycles", key_ack_cycles));
    expect_slots(32'b01_1000, "FLR of 3 and 5, disable of 9");
    $display("MEASURE keystore_flr_set_cycles %0d (two FLRs and a disable in one set)", key_ack_cycles);

    // First cycle after the set, a load onto a slot it cleared
    end_count[6] = 0;
    submit_now(6, 0, load_desc(OPERAND_BASE + 32, 0, 64'h8));
    wait_end(6, timed_out);
    check(!timed_out, "load after the set never ended");
    expect_status(end_status_of[6], STS_SUCCESS, "load in the first cycle after the set");
    expect_slots(32'b01_1001, "load after the set");

    // A load whose target mask meets the FLR part of the set
    rd_hold_id = int'(KEY_LOAD_ID);
    rd_hold_until = cycle + 400;
    end_count[7] = 0;
    submit(7, 0, load_desc(OPERAND_BASE + 32, 6, 64'h22));
    wait_cycles(50);
    check(key.slot_loading[6], "slot 6 not LOADING");
    function_reset_set(64'h22, 64'h20, 1'b0, cycles);
    expect_set_ack("FLR of 5, disable of 1");
    wait_end(7, timed_out);
    check(!timed_out, "load against the set never ended");
    expect_status(end_status_of[7], STS_KEY_REVOKED, "load whose target meets the FLR of the set");
    check(!key.slot_loading[6], "slot 6 still LOADING");
    expect_slots(32'b01_1001, "FLR of 5, disable of 1");

    // A load whose target mask meets only the disabled function
    rd_hold_until = cycle + 400;
    end_count[8] = 0;
    submit(8, 0, load_desc(OPERAND_BASE + 32, 7, 64'h2));
    wait_cycles(50);
    check(key.slot_loading[7], "slot 7 not LOADING");
    function_reset_set(64'h22, 64'h20, 1'b0, cycles);
    expect_set_ack("FLR of 5, disable of 1, second set");
    wait_end(8, timed_out);
    check(!timed_out, "load beside the set never ended");
    expect_status(end_status_of[8], STS_SUCCESS, "load whose target is only disabled");
    expect_slots(32'b1001_1001, "load beside the set");

    // PF FLR while a load runs: the load is dropped and every slot cleared
    rd_hold_until = cycle + 400;
    end_count[9] = 0;
    submit(9, 0, load_desc(OPERAND_BASE + 32, 8, 64'h200));
    wait_cycles(50);
    function_reset_set('1, '1, 1'b1, cycles);
    expect_set_ack("PF FLR with a load running");
    rd_hold_id = -1;
    wait_cycles(600);
    check(end_count[9] == 0, "load of the PF ended after the PF FLR");
    expect_slots('0, "PF FLR");
    check(key.slot_loading == '0, "slot LOADING after the PF FLR");
    end_case("keystore_flr_sets");
  endtask

  // SET ACK AGAINST ZEROIZE COMMANDS
  // Until hammer_until, a command for each hammered slot is raised in the
  // cycle in which the sweep clears that slot's last row. The store
  // registers its requests, so the command lands in the next cycle and marks
  // the slot again for a further pass.
  localparam logic [3:0] SWEEP_ROW_BEFORE_LAST = 4'(SLOT_WORDS / 32 - 2);
  localparam logic [3:0] SWEEP_ROW_LAST = 4'(SLOT_WORDS / 32 - 1);

  logic hammer_on = 1'b0;
  longint hammer_until = 0;
  slot_t hammer_slot[2];
  int hammer_hits[2];
  int hammer_marks[2];  // commands that landed on a swept slot
  logic hammer_raised[2] = '{1'b0, 1'b0};

  initial begin
    forever begin
      wait (hammer_on);
      while (hammer_on) begin
        @(negedge clk);
        key_cmd_valid = 1'b0;
        if (hammer_on && cycle < hammer_until) begin
          /*verilator unroll_disable*/
          for (int h = 0; h < 2; h++) begin
            if (hammer_raised[h] && u_keystore.zero_now[hammer_slot[h]]
                && !u_keystore.zero_mark[hammer_slot[h]]) begin
              hammer_marks[h]++;
            end
            hammer_raised[h] = 1'b0;
            if (u_keystore.zero_mark[hammer_slot[h]] && (u_keystore.sweep_slot == hammer_slot[h])
                && (u_keystore.sweep_row == SWEEP_ROW_LAST)) begin
              hammer_raised[h] = 1'b1;
              key_cmd_valid = 1'b1;
              key_cmd_all   = 1'b0;
              key_cmd_slot  = hammer_slot[h];
              hammer_hits[h]++;
            end
          end
        end
      end
    end
  end

  // An FLR of function 1 owns slot 1, while the PF keeps slot 20 marked and
  // marks slot 1 again each time the sweep has cleared it. The key store must
  // ack within one sweep pass over every slot and the cycles that mark them.
  // The commands stop 450 cycles into the set, so that no mark outlives the
  // zeroization bound of the checker when the ack is held.
  localparam int unsigned SWEEP_PASS_BOUND = NUM_SLOTS * SLOT_WORDS / 32 + 4;

  task automatic case_key_set_commands();
    localparam slot_t SET_SLOT = slot_t'(1);
    localparam slot_t OTHER_SLOT = slot_t'(20);
    status_e st;
    int cycles;
    longint start;
    begin_case();
    reset_all();
    put_field(OPERAND_BASE + 32, D_VALUE);
    run_load(0, OPERAND_BASE + 32, SET_SLOT, 64'h2, st);
    expect_status(st, STS_SUCCESS, "load of the slot of function 1");
    run_load(1, OPERAND_BASE + 32, OTHER_SLOT, 64'h4, st);
    expect_status(st, STS_SUCCESS, "load of the slot of function 2");

    key_command(1'b0, OTHER_SLOT);
    hammer_slot[0] = OTHER_SLOT;
    hammer_slot[1] = SET_SLOT;
    hammer_hits[0] = 0;
    hammer_hits[1] = 0;
    hammer_marks[0] = 0;
    hammer_marks[1] = 0;
    hammer_until = cycle + 452;
    hammer_on = 1'b1;
    function_reset(1, 1'b0, 1'b1, cycles);
    check(hammer_marks[0] > 0 && hammer_marks[1] > 0, $sformatf(
          "commands marked slot %0d again %0d times and slot %0d %0d times after their sweeps (%0d and %0d raised)",
          OTHER_SLOT, hammer_marks[0], SET_SLOT, hammer_marks[1], hammer_hits[0], hammer_hits[1]));
    check(key_ack_cycles >= 0 && key_ack_cycles <= SWEEP_PASS_BOUND, $sformatf(
          "key store acked the set after %0d cycles under zeroize commands, bound %0d",
          key_ack_cycles, SWEEP_PASS_BOUND));
    check(!key.slot_valid[SET_SLOT] && !key.slot_loading[SET_SLOT], "slot of the set not empty at the ack");
    $display("MEASURE keystore_set_ack_under_commands_cycles %0d (FLR of function 1, slots %0d and %0d marked again %0d and %0d times)",
             key_ack_cycles, SET_SLOT, OTHER_SLOT, hammer_marks[1], hammer_marks[0]);

    // Commands stopped, both slots clear within one pass
    @(negedge clk);
    hammer_on = 1'b0;
    wait_cycles(2);
    start = cycle;
    while (key_busy && cycle - start < 1000) @(posedge clk);
    check(!key_busy, "store still busy after the commands stopped");
    expect_slots('0, "after the commands stopped");
    end_case("keystore_set_commands");
  endtask
