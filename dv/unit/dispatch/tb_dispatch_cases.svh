  // OPERANDS
  localparam logic [255:0] E_VALUE = 256'h1D0C_4E6F_9A21_77B3_0F00_3C58_E2D1_4A6B_8C3E_5F71_09B2_A4C6_D8E0_F213_2437_0001;
  localparam logic [255:0] D_VALUE = 256'h5A1B_2C3D_4E5F_6071_8293_A4B5_C6D7_E8F9_0A1B_2C3D_4E5F_6071_8293_A4B5_C6D7_E8F9;

  function automatic logic [255:0] e_with(input logic [7:0] status_byte, input logic [7:0] length);
    logic [255:0] e;
    e = E_VALUE;
    e[7:0] = status_byte;
    e[15:8] = length;
    return e;
  endfunction

  task automatic run_sign(input job_t tag, input func_t func, input logic [63:0] in_addr,
                          input logic [63:0] out_addr, input logic in_slot, input slot_t slot,
                          output status_e status);
    logic timed_out;
    end_count[tag] = 0;
    submit(tag, func, sign_desc(in_addr, out_addr, in_slot, slot));
    wait_end(tag, timed_out);
    check(!timed_out, $sformatf("job %0d never ended", tag));
    status = end_status_of[tag];
  endtask

  task automatic run_load(input job_t tag, input logic [63:0] in_addr, input slot_t slot,
                          input logic [63:0] owner, output status_e status);
    logic timed_out;
    end_count[tag] = 0;
    submit(tag, '0, load_desc(in_addr, slot, owner));
    wait_end(tag, timed_out);
    check(!timed_out, $sformatf("load %0d never ended", tag));
    status = end_status_of[tag];
  endtask

  task automatic expect_status(input status_e got, input status_e want, input string what);
    check(got == want, $sformatf("%s: status %s, expected %s", what, got.name(), want.name()));
  endtask

  // DECODE CHECK ORDER, RANDOM DESCRIPTORS ONE AT A TIME
  task automatic case_decode_order();
    logic [7:0] opcodes[] = '{8'h00, 8'h01, 8'h01, 8'h01, 8'h02, 8'h05, 8'h06, 8'h08, 8'h08, 8'h09, 8'hFF};
    logic [7:0] sizes[] = '{8'h00, 8'h00, 8'h00, 8'h01, 8'h03, 8'h04, 8'h07, 8'hFF};
    logic [31:0] lengths[] = '{0, 32, 32, 64, 64, 96};
    func_t funcs[] = '{0, 0, 1, 2, 5};
    slot_t slots[] = '{0, 0, 1, 2, 31};
    int passes;
    begin_case();
    reset_all();
    put_field(OPERAND_BASE, E_VALUE);
    put_field(OPERAND_BASE + 32, D_VALUE);
    passes = 0;
    for (int n = 0; n < 400; n++) begin
      desc_t d;
      func_t func;
      status_e want;
      status_e got;
      int reads_before;
      logic timed_out;
      job_t tag;
      tag = job_t'(n);
      // A valid sign or load, then up to three random faults
      func = funcs[$urandom_range(funcs.size()-1)];
      if ($urandom_range(3) == 0) begin
        d = load_desc(OPERAND_BASE + 32, slots[$urandom_range(slots.size()-1)], 64'(1) << $urandom_range(3));
        if ($urandom_range(1) == 0) func = '0;
      end else begin
        d = sign_desc(OPERAND_BASE, RESULT_BASE + 64 * (n % 4), 1'($urandom_range(1)),
                      slots[$urandom_range(slots.size()-1)]);
      end
      for (int m = $urandom_range(3); m > 0; m--) begin
        case ($urandom_range(10))
          0: d.opcode = opcodes[$urandom_range(opcodes.size()-1)];
          1: d.size = sizes[$urandom_range(sizes.size()-1)];
          2: d.flags_rsvd = 7'(1 << $urandom_range(6));
          3: d.slot_rsvd = 3'(1 << $urandom_range(2));
          4: d.reserved_hi[$urandom_range(191)] = 1'b1;
          5: d.owner_mask = 64'(1) << $urandom_range(63);
          6: d.in_len = lengths[$urandom_range(lengths.size()-1)];
          7: d.out_len = lengths[$urandom_range(lengths.size()-1)];
          8: d.key_in_slot = !d.key_in_slot;
          9: d.slot = slots[$urandom_range(slots.size()-1)];
          default: func = funcs[$urandom_range(funcs.size()-1)];
        endcase
      end
      d.in_addr = (d.opcode == 8'h08) ? OPERAND_BASE + 32 : OPERAND_BASE;
      d.out_addr = RESULT_BASE + 64 * (n % 4);
      want = ref_decode(d, func, 1'b0);
      reads_before = rd_requests;
      end_count[tag] = 0;
      submit(tag, func, d);
      wait_end(tag, timed_out);
      got = end_status_of[tag];
      check(!timed_out, $sformatf("descriptor %0d never ended", n));
      expect_status(got, want, $sformatf("descriptor %0d op %02x size %02x", n, d.opcode, d.size));
      if (want != STS_SUCCESS) check(rd_requests == reads_before, $sformatf("descriptor %0d read operands", n));
      if (want == STS_SUCCESS) begin
        passes++;
        if (d.opcode == 8'h08) begin
          ref_valid[d.slot] = 1'b1;
          ref_owner[d.slot] = d.owner_mask;
        end else begin
          check(get_field(d.out_addr + 32) == E_VALUE, $sformatf("descriptor %0d s field", n));
          check(get_field(d.out_addr) == D_VALUE, $sformatf("descriptor %0d r field", n));
        end
      end
    end
    check(passes > 25, $sformatf("only %0d descriptors passed decode", passes));
    end_case("dispatch_decode_order");
  endtask

  // KEY_LOAD, SLOT USE AND RANGE CHECKS
  task automatic case_key_load();
    status_e st;
    begin_case();
    reset_all();
    put_field(OPERAND_BASE, E_VALUE);
    put_field(OPERAND_BASE + 32, D_VALUE);
    put_field(OPERAND_BASE + 64, 256'h0);
    put_field(OPERAND_BASE + 96, N256);
    put_field(OPERAND_BASE + 128, N256 - 1);
    put_field(OPERAND_BASE + 160, 256'h1);

    run_load(1, OPERAND_BASE + 32, 5, 64'h4, st);
    expect_status(st, STS_SUCCESS, "load slot 5");
    check(key.slot_valid[5], "slot 5 not valid after load");
    run_sign(2, 2, OPERAND_BASE, RESULT_BASE, 1'b1, 5, st);
    expect_status(st, STS_SUCCESS, "owner sign");
    check(get_field(RESULT_BASE) == D_VALUE, "slot key not copied");
    check(get_field(RESULT_BASE + 32) == E_VALUE, "e not staged");
    run_sign(3, 3, OPERAND_BASE, RESULT_BASE, 1'b1, 5, st);
    expect_status(st, STS_KEY_ACCESS, "foreign sign");
    run_load(4, OPERAND_BASE + 32, 5, 64'h1, st);
    expect_status(st, STS_KEY_ACCESS, "load onto valid slot");

    run_load(5, OPERAND_BASE + 64, 6, 64'h1, st);
    expect_status(st, STS_INVALID_INPUT, "load d = 0");
    run_load(6, OPERAND_BASE + 96, 6, 64'h1, st);
    expect_status(st, STS_INVALID_INPUT, "load d = n");
    check(!key.slot_valid[6] && !key.slot_loading[6], "slot 6 not empty after failed loads");
    run_load(7, OPERAND_BASE + 128, 6, 64'h1, st);
    expect_status(st, STS_SUCCESS, "load d = n - 1");
    run_sign(8, 0, OPERAND_BASE, RESULT_BASE + 64, 1'b1, 6, st);
    expect_status(st, STS_SUCCESS, "sign with n - 1");
    check(get_field(RESULT_BASE + 64) == N256 - 1, "n - 1 key not copied");

    put_field(OPERAND_BASE + 192, E_VALUE);
    put_field(OPERAND_BASE + 224, N256);
    run_sign(9, 1, OPERAND_BASE + 192, RESULT_BASE, 1'b0, 0, st);
    expect_status(st, STS_INVALID_INPUT, "inline d = n");
    put_field(OPERAND_BASE + 224, 256'h0);
    run_sign(10, 1, OPERAND_BASE + 192, RESULT_BASE, 1'b0, 0, st);
    expect_status(st, STS_INVALID_INPUT, "inline d = 0");
    put_field(OPERAND_BASE + 224, 256'h1);
    run_sign(11, 1, OPERAND_BASE + 192, RESULT_BASE + 128, 1'b0, 0, st);
    expect_status(st, STS_SUCCESS, "inline d = 1");
    check(get_field(RESULT_BASE + 128) == 256'h1, "inline key not staged");
    end_case("dispatch_key_load");
  endtask

  // KEY_LOAD AGAINST ZEROIZE AND FLR
  task automatic case_key_load_races();
    status_e st;
    logic timed_out;
    int cycles;
    begin_case();
    reset_all();
    put_field(OPERAND_BASE + 32, D_VALUE);

    rd_hold_id = int'(KEY_LOAD_ID);
    rd_hold_until = cycle + 400;
    end_count[1] = 0;
    submit(1, 0, load_desc(OPERAND_BASE + 32, 7, 64'h2));
    wait_cycles(50);
    check(key.slot_loading[7], "slot 7 not LOADING");
    key_command(1'b0, 7);
    wait_end(1, timed_out);
    expect_status(end_status_of[1], STS_KEY_REVOKED, "load against zeroize");
    check(!key.slot_valid[7], "zeroized load left the slot valid");
    rd_hold_id = -1;
    run_load(2, OPERAND_BASE + 32, 7, 64'h2, st);
    expect_status(st, STS_SUCCESS, "reload after revoke");

    end_count[3] = 0;
    end_count[4] = 0;
    submit(3, 0, load_desc(OPERAND_BASE + 32, 8, 64'h2));
    submit(4, 0, load_desc(OPERAND_BASE + 32, 8, 64'h4));
    wait_end(3, timed_out);
    wait_end(4, timed_out);
    expect_status(end_status_of[3], STS_SUCCESS, "first of two loads");
    expect_status(end_status_of[4], STS_KEY_ACCESS, "second of two loads");

    // A function disable keeps the slots, an FLR of an owner clears them
    function_reset(1, 1'b0, 1'b0, cycles);
    check(key.slot_valid[8], "function disable zeroized an owned slot");
    function_reset(1, 1'b0, 1'b1, cycles);
    check(!key.slot_valid[8], "FLR of the owner left the slot valid");

    rd_hold_id = int'(KEY_LOAD_ID);
    rd_hold_until = cycle + 400;
    end_count[5] = 0;
    submit(5, 0, load_desc(OPERAND_BASE + 32, 9, 64'h8));
    wait_cycles(50);
    function_reset(3, 1'b0, 1'b1, cycles);
    wait_end(5, timed_out);
    expect_status(end_status_of[5], STS_KEY_REVOKED, "load against FLR of its owner");
    check(!key.slot_valid[9], "FLR left the loaded slot valid");
    rd_hold_id = -1;
    end_case("keystore_load_races");
  endtask

  // ZEROIZE OR RELOAD BETWEEN DECODE AND COPY
  task automatic case_zeroize_copy();
    status_e st;
    logic timed_out;
    begin_case();
    reset_all();
    put_field(OPERAND_BASE, E_VALUE);
    put_field(OPERAND_BASE + 32, D_VALUE);
    run_load(1, OPERAND_BASE + 32, 3, 64'h2, st);
    expect_status(st, STS_SUCCESS, "load slot 3");

    rd_hold_id = 1;
    rd_hold_until = cycle + 300;
    end_count[2] = 0;
    submit(2, 1, sign_desc(OPERAND_BASE, RESULT_BASE, 1'b1, 3));
    wait_cycles(30);
    key_command(1'b0, 3);
    wait_end(2, timed_out);
    expect_status(end_status_of[2], STS_KEY_REVOKED, "copy after zeroize");

    run_load(3, OPERAND_BASE + 32, 3, 64'h2, st);
    expect_status(st, STS_SUCCESS, "reload slot 3");
    rd_hold_id = 1;
    rd_hold_until = cycle + 600;
    end_count[4] = 0;
    submit(4, 1, sign_desc(OPERAND_BASE, RESULT_BASE, 1'b1, 3));
    wait_cycles(30);
    key_command(1'b0, 3);
    wait_cycles(450);
    run_load(5, OPERAND_BASE + 32, 3, 64'h2, st);
    expect_status(st, STS_SUCCESS, "reload for the same owner");
    wait_end(4, timed_out);
    expect_status(end_status_of[4], STS_KEY_REVOKED, "copy after reload");
    rd_hold_id = -1;

    run_sign(6, 1, OPERAND_BASE, RESULT_BASE, 1'b1, 3, st);
    expect_status(st, STS_SUCCESS, "sign on the reloaded slot");
    end_case("keystore_zeroize_copy");
  endtask

  // EARLY ENDS AND ENGINE STATUSES
  task automatic case_early_end();
    status_e st;
    int writes_before;
    begin_case();
    reset_all();
    void_tail = 300;
    put_field(OPERAND_BASE, E_VALUE);
    put_field(OPERAND_BASE + 32, D_VALUE);

    rd_err_lo = OPERAND_BASE;
    rd_err_hi = OPERAND_BASE;
    run_sign(1, 1, OPERAND_BASE, RESULT_BASE, 1'b0, 0, st);
    expect_status(st, STS_DMA_ERROR, "read error");
    check(end_cycle[1] >= last_void_cycle + 300, $sformatf(
          "end %0d cycles after the void, before the ID was idle", end_cycle[1] - last_void_cycle));
    rd_err_lo = '1;
    rd_err_hi = '0;
    void_tail = 40;

    wr_err_lo = RESULT_BASE + 32;
    wr_err_hi = RESULT_BASE + 32;
    run_sign(2, 1, OPERAND_BASE, RESULT_BASE, 1'b0, 0, st);
    expect_status(st, STS_DMA_ERROR, "write error");
    wr_err_lo = '1;
    wr_err_hi = '0;

    writes_before = wr_requests;
    put_field(OPERAND_BASE + 64, e_with(8'hF1, 0));
    put_field(OPERAND_BASE + 96, D_VALUE);
    run_sign(3, 1, OPERAND_BASE + 64, RESULT_BASE, 1'b0, 0, st);
    expect_status(st, STS_FAULT, "engine fault");
    put_field(OPERAND_BASE + 64, e_with(8'hF2, 0));
    run_sign(4, 1, OPERAND_BASE + 64, RESULT_BASE, 1'b0, 0, st);
    expect_status(st, STS_ZERO_RESULT, "zero result");
    put_field(OPERAND_BASE + 64, e_with(8'hF4, 0));
    run_sign(5, 1, OPERAND_BASE + 64, RESULT_BASE, 1'b0, 0, st);
    expect_status(st, STS_INVALID_INPUT, "engine input check");
    check(wr_requests == writes_before, "failed job wrote a result");
    end_case("dispatch_early_end");
  endtask

  // CONTEXT CHOICE AND DOUBLE BUFFERING
  task automatic case_assignment();
    logic [7:0] lengths[4] = '{8'd40, 8'd10, 8'd20, 8'd30};
    axi_id_t first_ids[$];
    logic timed_out;
    begin_case();
    reset_all();
    rd_ids.delete();
    for (int j = 0; j < 6; j++) begin
      put_field(OPERAND_BASE + 64 * j, e_with(8'h00, (j < 4) ? lengths[j] : 8'd0));
      put_field(OPERAND_BASE + 64 * j + 32, D_VALUE);
    end
    for (int j = 0; j < 6; j++) end_count[j] = 0;
    for (int j = 0; j < 4; j++) submit(job_t'(j), 1, sign_desc(OPERAND_BASE + 64 * j, RESULT_BASE + 64 * j, 1'b0, 0));
    wait_cycles(400);
    for (int j = 4; j < 6; j++) submit(job_t'(j), 2, sign_desc(OPERAND_BASE + 64 * j, RESULT_BASE + 64 * j, 1'b0, 0));
    for (int j = 0; j < 6; j++) wait_end(job_t'(j), timed_out);
    for (int i = 0; i < rd_ids.size(); i += 2) first_ids.push_back(rd_ids[i]);
    check(first_ids.size() == 6, $sformatf("%0d staged jobs, expected 6: %p", first_ids.size(), rd_ids));

    // The expected order holds for the four-engine build only
    if (first_ids.size() == 6 && NUM_ENGINES == 4) begin
      check(first_ids[0] == 1 && first_ids[1] == 3 && first_ids[2] == 5 && first_ids[3] == 7,
            "idle engines not taken in index order");
      check(first_ids[4] == 4, $sformatf("job 4 staged on ID %0d, expected 4 (engine 1 ends first)", first_ids[4]));
      check(first_ids[5] == 6, $sformatf("job 5 staged on ID %0d, expected 6 (engine 2 next)", first_ids[5]));
    end
    for (int j = 0; j < 6; j++) begin
      expect_status(end_status_of[j], STS_SUCCESS, $sformatf("job %0d", j));
      check(get_field(RESULT_BASE + 64 * j + 32) == e_with(8'h00, (j < 4) ? lengths[j] : 8'd0),
            $sformatf("job %0d result", j));
    end
    if (NUM_ENGINES == 4) check(end_cycle[4] < end_cycle[0], "short job on the soonest engine did not finish first");

    // Sixteen jobs through eight contexts
    rd_ids.delete();
    put_field(OPERAND_BASE, E_VALUE);
    put_field(OPERAND_BASE + 32, D_VALUE);
    for (int j = 0; j < 16; j++) end_count[j] = 0;
    for (int j = 0; j < 16; j++) submit(job_t'(j), func_t'(j % 4), sign_desc(OPERAND_BASE, RESULT_BASE + 64 * j, 1'b0, 0));
    for (int j = 0; j < 16; j++) begin
      wait_end(job_t'(j), timed_out);
      expect_status(end_status_of[j], STS_SUCCESS, $sformatf("stream job %0d", j));
      check(get_field(RESULT_BASE + 64 * j) == D_VALUE, $sformatf("stream job %0d r", j));
      check(end_count[j] == 1, $sformatf("stream job %0d ended %0d times", j, end_count[j]));
    end

    // Engine use with a full queue of long jobs, sixteen jobs in flight at most
    put_field(OPERAND_BASE + 64, e_with(8'h00, 8'd100));
    put_field(OPERAND_BASE + 96, D_VALUE);
    begin
      longint start;
      longint busy_start;
      longint elapsed;
      for (int j = 0; j < 16; j++) end_count[j] = 0;
      start = cycle;
      busy_start = engine_busy_cycles;
      for (int j = 0; j < 48; j++) begin
        if (j >= 16) begin
          wait_end(job_t'(j % 16), timed_out);
          expect_status(end_status_of[j%16], STS_SUCCESS, $sformatf("long job %0d", j - 16));
          end_count[j%16] = 0;
        end
        submit(job_t'(j % 16), func_t'(j % 4), sign_desc(OPERAND_BASE + 64, RESULT_BASE, 1'b0, 0));
      end
      for (int j = 0; j < 16; j++) wait_end(job_t'(j), timed_out);
      elapsed = cycle - start;
      $display("MEASURE dispatch_engine_use_percent %0d (48 jobs of %0d cycles, %0d model engines)",
               100 * (engine_busy_cycles - busy_start) / (NUM_ENGINES * elapsed), 200 + 64 * 100, NUM_ENGINES);
      $display("MEASURE dispatch_jobs_per_million_cycles %0d (%0d model engines)", 48_000_000 / elapsed,
               NUM_ENGINES);
      check(100 * (engine_busy_cycles - busy_start) >= 90 * NUM_ENGINES * elapsed,
            "engines idle more than a tenth of the time with a full queue");
    end
    end_case("dispatch_assignment");
  endtask

  // FUNCTION RESET
  task automatic case_function_reset();
    logic timed_out;
    int cycles;
    begin_case();
    reset_all();
    put_field(OPERAND_BASE, e_with(8'h00, 8'd20));
    put_field(OPERAND_BASE + 32, D_VALUE);
    for (int j = 0; j < 4; j++) end_count[j] = 0;
    submit(0, 3, sign_desc(OPERAND_BASE, RESULT_BASE, 1'b0, 0));
    submit(1, 4, sign_desc(OPERAND_BASE, RESULT_BASE + 64, 1'b0, 0));
    wait_cycles(300);
    function_reset(3, 1'b0, 1'b1, cycles);
    $display("MEASURE dispatch_flr_running_job_cycles %0d", cycles);
    check(cycles < 2000, $sformatf("running job dropped in %0d cycles", cycles));
    wait_end(1, timed_out);
    wait_cycles(200);
    check(end_count[0] == 0, "dropped job ended");
    expect_status(end_status_of[1], STS_SUCCESS, "other function");

    void_tail = 200;
    rd_hold_id = 1;
    rd_hold_until = cycle + 1000;
    submit(2, 3, sign_desc(OPERAND_BASE, RESULT_BASE, 1'b0, 0));
    wait_cycles(40);
    function_reset(3, 1'b0, 1'b0, cycles);
    $display("MEASURE dispatch_flr_staging_job_cycles %0d (void tail 200)", cycles);
    check(cycles >= 200, $sformatf("ack after %0d cycles, before the voided ID was idle", cycles));
    check(cycles < 2000, $sformatf("staging job dropped in %0d cycles", cycles));
    wait_cycles(1200);
    check(end_count[2] == 0, "dropped staging job ended");
    rd_hold_id = -1;
    void_tail = 40;
    check(ctx_scrub_done && (&u_dispatch.ctx_free), "contexts not free after the resets");
    end_case("dispatch_function_reset");
  endtask

  // TAMPER
  task automatic case_tamper();
    status_e st;
    logic timed_out;
    begin_case();
    reset_all();
    put_field(OPERAND_BASE, e_with(8'h00, 8'd30));
    put_field(OPERAND_BASE + 32, D_VALUE);
    put_field(OPERAND_BASE + 64, E_VALUE);
    put_field(OPERAND_BASE + 96, D_VALUE);
    run_load(1, OPERAND_BASE + 32, 2, 64'h2, st);
    expect_status(st, STS_SUCCESS, "load before tamper");
    for (int j = 2; j < 5; j++) end_count[j] = 0;
    submit(2, 1, sign_desc(OPERAND_BASE, RESULT_BASE, 1'b0, 0));
    submit(3, 1, sign_desc(OPERAND_BASE, RESULT_BASE + 64, 1'b1, 2));
    wait_cycles(300);
    rd_hold_id = 5;
    rd_hold_until = cycle + 500;
    submit(4, 1, sign_desc(OPERAND_BASE, RESULT_BASE + 128, 1'b0, 0));
    wait_cycles(20);
    @(negedge clk);
    tamper = 1'b1;
    for (int j = 2; j < 5; j++) begin
      wait_end(job_t'(j), timed_out);
      expect_status(end_status_of[j], STS_TAMPER, $sformatf("job %0d in flight at tamper", j));
    end
    rd_hold_id = -1;
    wait_cycles(600);
    check(key.slot_valid == '0, "slot valid after tamper");
    run_sign(5, 1, OPERAND_BASE + 64, RESULT_BASE, 1'b1, 2, st);
    expect_status(st, STS_TAMPER, "slot job while tamper is high");
    run_load(6, OPERAND_BASE + 32, 4, 64'h2, st);
    expect_status(st, STS_TAMPER, "load while tamper is high");
    run_sign(7, 1, OPERAND_BASE + 64, RESULT_BASE, 1'b0, 0, st);
    expect_status(st, STS_SUCCESS, "inline job while tamper is high");
    @(negedge clk);
    tamper = 1'b0;
    end_case("dispatch_tamper");
  endtask

  // TAMPER AND FUNCTION RESET DURING UNLOAD
  task automatic case_unload_stop();
    logic timed_out;
    int cycles;
    longint writes_before;
    begin_case();
    reset_all();
    put_field(OPERAND_BASE, E_VALUE);
    put_field(OPERAND_BASE + 32, D_VALUE);

    @(negedge clk);
    wr_stall = 1'b1;
    writes_before = wr_requests;
    end_count[1] = 0;
    submit(1, 2, sign_desc(OPERAND_BASE, RESULT_BASE, 1'b0, 0));
    while (wr_requests == writes_before) @(posedge clk);
    wait_cycles(20);
    fork
      begin
        wait_cycles(1000);
        @(negedge clk);
        wr_stall = 1'b0;
      end
    join_none
    function_reset(2, 1'b0, 1'b1, cycles);
    $display("MEASURE dispatch_flr_unloading_job_cycles %0d (write stalled 1000)", cycles);
    check(cycles >= 1000 && cycles < 2000, $sformatf(
          "ack %0d cycles after the reset, the stalled write was answered at 1000", cycles));
    wait_cycles(400);
    check(end_count[1] == 0, "job dropped in unload ended");
    check(&u_dispatch.ctx_free, "context not freed after the dropped unload");

    @(negedge clk);
    wr_stall = 1'b1;
    writes_before = wr_requests;
    end_count[2] = 0;
    submit(2, 3, sign_desc(OPERAND_BASE, RESULT_BASE + 64, 1'b0, 0));
    while (wr_requests == writes_before) @(posedge clk);
    wait_cycles(20);
    @(negedge clk);
    tamper = 1'b1;
    wait_cycles(200);
    check(end_count[2] == 0, "job ended before its write was answered");
    @(negedge clk);
    wr_stall = 1'b0;
    wait_end(2, timed_out);
    check(!timed_out, "job in unload never ended after tamper");
    expect_status(end_status_of[2], STS_TAMPER, "job in unload at tamper");
    check(wr_requests - writes_before <= 2, "writes issued after tamper");
    @(negedge clk);
    tamper = 1'b0;
    end_case("dispatch_unload_stop");
  endtask

  // ZEROIZATION TIME WITH EVERY SLOT FULL
  task automatic case_zeroize_time();
    status_e st;
    longint start;
    int worst;
    int cycles;
    begin_case();
    reset_all();
    put_field(OPERAND_BASE + 32, D_VALUE);
    worst = 0;
    for (int round = 0; round < 2; round++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        run_load(job_t'(s), OPERAND_BASE + 32, slot_t'(s), 64'h2, st);
        expect_status(st, STS_SUCCESS, $sformatf("load slot %0d", s));
      end
      check(key.slot_valid == '1, "not every slot valid");
      start = cycle;
      if (round == 0) key_command(1'b1, '0);
      else function_reset(0, 1'b1, 1'b1, cycles);
      wait_cycles(2);
      while (key_busy) @(posedge clk);
      cycles = int'(cycle - start);
      if (cycles > worst) worst = cycles;
      check(key.slot_valid == '0, "slot valid after zeroize");
      $display("MEASURE keystore_zeroize_all_cycles %0d (%s)", cycles, round == 0 ? "KEY_CMD" : "PF FLR");
    end
    check(worst <= 512, $sformatf("zeroize of all slots took %0d cycles, budget 512", worst));
    end_case("keystore_zeroize_time");
  endtask

  initial begin
    string group;
    string only;
    int seed;
    if (!$value$plusargs("group=%s", group)) group = "dispatch";
    if (!$value$plusargs("case=%s", only)) only = "";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    wait_cycles(2);
    if (group == "dispatch") begin
      if (only == "" || only == "decode_order") case_decode_order();
      if (only == "" || only == "key_load") case_key_load();
      if (only == "" || only == "early_end") case_early_end();
      if (only == "" || only == "assignment") case_assignment();
      if (only == "" || only == "function_reset") case_function_reset();
      if (only == "" || only == "tamper") case_tamper();
      if (only == "" || only == "unload_stop") case_unload_stop();
    end else begin
      if (only == "" || only == "key_load_races") case_key_load_races();
      if (only == "" || only == "zeroize_copy") case_zeroize_copy();
      if (only == "" || only == "zeroize_time") case_zeroize_time();
    end
    $finish;
  end
