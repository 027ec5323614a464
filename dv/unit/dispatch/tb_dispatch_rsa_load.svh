  // RSA KEY_LOAD THROUGH A CONTEXT
  localparam logic [63:0] LOAD_BASE = OPERAND_BASE + 64'h8000;
  localparam func_t TARGET_FUNC = func_t'(3);
  localparam logic [63:0] LOAD_OWNER = (64'h1 << TARGET_FUNC) | 64'h1;

  typedef enum int {
    STOP_DISABLE,     // func_enable of the PF falls
    STOP_PF_FLR,      // FLR of the PF, every function
    STOP_TAMPER,
    STOP_TARGET_FLR,  // FLR of a function in the owner mask
    STOP_TARGET_SET,  // FLR of the target with another function, beside a disable
    STOP_TARGET_DISABLED  // FLR of another function, the target only disabled
  } load_stop_e;

  localparam logic [NUM_FUNCS-1:0] TARGET_SET = (NUM_FUNCS'(1) << TARGET_FUNC) | (NUM_FUNCS'(1) << 5)
      | (NUM_FUNCS'(1) << 9);
  localparam logic [NUM_FUNCS-1:0] TARGET_SET_FLR = (NUM_FUNCS'(1) << TARGET_FUNC) | (NUM_FUNCS'(1) << 5);

  // Helpers that need no module state take it as arguments, so that they are
  // compiled once and not inlined into every caller.

  // Input fields in buffer order: N, e, p, q, d_p, d_q, q_inv. The low bytes
  // of N steer the model engine: status in [7:0], run length in [15:8].
  function automatic void rsa_load_input(input logic [7:0] size, input logic [7:0] seed, input logic [15:0] control,
                                         output big_t fields[7]);
    /*verilator no_inline_task*/
    int s;
    s = field_len(size) / 8;
    fields[0] = modulus_of(size, seed);
    fields[0][15:0] = control;
    fields[1] = big_t'(32'h0001_0001);
    /*verilator unroll_disable*/
    for (int v = 2; v < 7; v++) begin
      fields[v] = '0;
      /*verilator unroll_disable*/
      for (int w = 0; w < s / 2; w++) fields[v][64*w+:64] = {8'(v), seed, 16'(w), 32'h5EC0_0000 ^ 32'(v * 613 + w)};
    end
  endfunction

  function automatic void put_rsa_input(input tb_memory host, input logic [7:0] size, input big_t fields[7]);
    int l;
    logic [63:0] at;
    l = field_len(size);
    host.put_value(LOAD_BASE, fields[0], l);
    host.put_value(LOAD_BASE + l, fields[1], 4);
    at = LOAD_BASE + l + 4;
    /*verilator unroll_disable*/
    for (int v = 2; v < 7; v++) begin
      host.put_value(at, fields[v], l / 2);
      at += l / 2;
    end
  endfunction

  // The slot in the order of rsa_slot_image: input fields, then the values
  // the model engine leaves in the context
  function automatic void rsa_loaded_image(input logic [7:0] size, input big_t fields[7], output big_t values[13]);
    /*verilator no_inline_task*/
    int s;
    s = field_len(size) / 8;
    /*verilator unroll_disable*/
    for (int v = 0; v < 13; v++) values[v] = '0;
    values[0] = fields[2];
    values[1] = fields[3];
    values[2] = fields[4];
    values[3] = fields[5];
    values[4] = fields[6];
    values[5] = fields[0];
    /*verilator unroll_disable*/
    for (int w = 0; w < s / 2; w++) begin
      values[6][64*w+:64] = load_word(4, w);
      values[7][64*w+:64] = load_word(5, w);
    end
    /*verilator unroll_disable*/
    for (int w = 0; w < s; w++) values[8][64*w+:64] = load_word(3, w);
    values[9] = fields[1];
    /*verilator unroll_disable*/
    for (int k = 0; k < 3; k++) values[10+k] = big_t'(load_word(k, 0));
  endfunction

  task automatic submit_rsa_load(input job_t tag, input logic [7:0] size, input slot_t slot);
    desc_t d;
    d = job_desc(OP_LOAD, size, 1'b0, slot, LOAD_BASE, '0);
    d.owner_mask = LOAD_OWNER;
    end_count[tag] = 0;
    submit(tag, 0, d);
  endtask

  // The context map that the load program finds when it starts
  function automatic string load_staged_error(input logic [63:0] snap[1024], input logic [7:0] size,
                                              input big_t fields[7], input string what);
    /*verilator no_inline_task*/
    ctx_addr_t places[7] = '{RSA_N_BASE, RSA_E_BASE, RSA_P_BASE, RSA_Q_BASE, RSA_DP_BASE, RSA_DQ_BASE, RSA_QINV_BASE};
    int s;
    string error;
    s = field_len(size) / 8;
    /*verilator unroll_disable*/
    for (int v = 0; v < 7; v++) begin
      int words;
      words = (v == 0) ? s : (v == 1) ? 1 : s / 2;
      error = staged_error(snap, places[v], fields[v], words, words + 1, $sformatf("%s field %0d", what, v));
      if (error != "") return error;
    end
    /*verilator unroll_disable*/
    for (int a = 146; a < 152; a++) begin
      if (snap[a] != '0) return $sformatf("%s: context word %0d not zero at start", what, a);
    end
    return "";
  endfunction

  // Every value of an RSA slot, as a sign copies it into the context
  function automatic string rsa_slot_error(input logic [63:0] snap[1024], input logic [7:0] size,
                                           input big_t values[13], input string what);
    /*verilator no_inline_task*/
    ctx_addr_t places[13] = '{
        RSA_P_BASE, RSA_Q_BASE, RSA_DP_BASE, RSA_DQ_BASE, RSA_QINV_BASE, RSA_N_BASE, RSA_R2P_BASE,
        RSA_R2Q_BASE, RSA_R2N_BASE, RSA_E_BASE, 10'd148, 10'd149, 10'd150
    };
    string names[13] = '{"p", "q", "d_p", "d_q", "q_inv", "N", "R^2 mod p", "R^2 mod q", "R^2 mod N", "e",
                         "n' of p", "n' of q", "n' of N"};
    int s;
    string error;
    s = field_len(size) / 8;
    /*verilator unroll_disable*/
    for (int v = 0; v < 13; v++) begin
      int words;
      words = (v == 5 || v == 8) ? s : (v >= 9) ? 1 : s / 2;
      error = staged_error(snap, places[v], values[v], words, (v >= 9) ? 1 : words + 1, $sformatf("%s %s", what, names[v]));
      if (error != "") return error;
    end
    if (snap[145] != '0 || snap[151] != '0) return $sformatf("%s: words beside e and n' not zero", what);
    return "";
  endfunction

  task automatic expect_load_staged(input int engine, input logic [7:0] size, input big_t fields[7],
                                    input string what);
    string error;
    if (engine < 0) begin
      check(1'b0, $sformatf("%s: no engine started", what));
    end else begin
      error = load_staged_error(eng_snap[engine], size, fields, what);
      check(error == "", error);
    end
  endtask

  task automatic expect_rsa_slot(input int engine, input logic [7:0] size, input big_t values[13],
                                 input string what);
    string error;
    if (engine < 0) begin
      check(1'b0, $sformatf("%s: no engine started", what));
    end else begin
      error = rsa_slot_error(eng_snap[engine], size, values, what);
      check(error == "", error);
    end
  endtask

  task automatic expect_slot_empty(input slot_t slot, input string what);
    wait_cycles(600);
    check(!key.slot_valid[slot] && !key.slot_loading[slot], $sformatf("%s: slot %0d not empty", what, slot));
  endtask

  // No key word is left in any context once the dispatcher is idle
  task automatic expect_contexts_clear(input string what);
    longint start;
    start = cycle;
    while (!(&u_dispatch.ctx_free) && cycle - start < 5000) @(posedge clk);
    check(&u_dispatch.ctx_free, $sformatf("%s: contexts not free", what));
    /*verilator unroll_disable*/
    for (int e = 0; e < NUM_ENGINES; e++)
      check(ctx_zeroed[e] == '1, $sformatf("%s: engine %0d context not zeroized", what, e));
  endtask

  // A sign from the slot, with every slot word checked in the context
  task automatic sign_from_loaded(input job_t tag, input logic [7:0] size, input slot_t slot, input big_t fields[7],
                                  input string what);
    big_t values[13];
    big_t m;
    desc_t d;
    status_e st;
    int engine;
    int l;
    l = field_len(size);
    rsa_loaded_image(size, fields, values);
    m = fields[0] >> 1;
    m[15:0] = 16'h0100;
    put_value(OPERAND_BASE, m, l);
    fill_bytes(RESULT_BASE, l + 8, 8'h5A);
    d = job_desc(OP_CRT, size, 1'b1, slot, OPERAND_BASE, RESULT_BASE);
    run_job(tag, TARGET_FUNC, d, st, engine);
    expect_status(st, STS_SUCCESS, what);
    expect_rsa_slot(engine, size, values, what);
    check(get_value(RESULT_BASE, l) == m, $sformatf("%s: result", what));
  endtask

  // One load that ends as wanted; a good one is checked word by word through a sign
  task automatic rsa_load(input job_t tag, input logic [7:0] size, input slot_t slot, input logic [15:0] control,
                          input status_e want, input string what);
    big_t fields[7];
    logic timed_out;
    int starts_before[NUM_ENGINES];
    int engine;
    rsa_load_input(size, 8'(tag + 7 * slot), control, fields);
    put_rsa_input(memory, size, fields);
    /*verilator unroll_disable*/
    for (int e = 0; e < NUM_ENGINES; e++) starts_before[e] = eng_starts[e];
    submit_rsa_load(tag, size, slot);
    wait_end(tag, timed_out);
    check(!timed_out, $sformatf("%s never ended", what));
    expect_status(end_status_of[tag], want, what);
    engine = -1;
    /*verilator unroll_disable*/
    for (int e = 0; e < NUM_ENGINES; e++) if (eng_starts[e] != starts_before[e]) engine = e;
    expect_load_staged(engine, size, fields, what);
    if (want == STS_SUCCESS) begin
      check(end_slot_valid[tag][slot], $sformatf("%s: completion before the slot was valid", what));
      check(key.slot_valid[slot] && key.slot_type[slot] == key_type_of(size_e'(size)) && key.slot_owner[slot] == LOAD_OWNER,
            $sformatf("%s: slot %0d state after the load", what, slot));
      ref_valid[slot] = 1'b1;
      ref_owner[slot] = LOAD_OWNER;
      ref_size[slot]  = size;
      expect_contexts_clear(what);
      sign_from_loaded(job_t'(tag + 1), size, slot, fields, {what, ", sign"});
    end else begin
      expect_slot_empty(slot, what);
      expect_contexts_clear(what);
    end
  endtask

  task automatic case_rsa_load();
    logic [7:0] sizes[3] = '{8'h04, 8'h05, 8'h06};
    begin_case();
    reset_all();
    /*verilator unroll_disable*/
    for (int z = 0; z < 3; z++) begin
      slot_t slot;
      slot = slot_t'(20 + z);
      rsa_load(2, sizes[z], slot, 16'h0201, STS_SUCCESS, $sformatf("RSA KEY_LOAD size %0d", z));

      // Refused keys leave the slot empty, and the slot can be loaded again
      rsa_load(4, sizes[z], slot_t'(24 + z), 16'h01F4, STS_INVALID_INPUT, $sformatf("refused RSA KEY_LOAD size %0d", z));
      rsa_load(5, sizes[z], slot_t'(24 + z), 16'h01F1, STS_FAULT, $sformatf("RSA KEY_LOAD size %0d ending FAULT", z));
      rsa_load(6, sizes[z], slot_t'(24 + z), 16'h0101, STS_SUCCESS, $sformatf("RSA KEY_LOAD size %0d after a refusal", z));

      // A bus error on the last field ends the load before the program
      begin
        logic timed_out;
        big_t fields[7];
        int starts;
        starts = 0;
        /*verilator unroll_disable*/
        for (int e = 0; e < NUM_ENGINES; e++) starts += eng_starts[e];
        rsa_load_input(sizes[z], 8'h44, 16'h0101, fields);
        put_rsa_input(memory, sizes[z], fields);
        rd_err_lo = LOAD_BASE + 64'(field_len(sizes[z]) + 4 + 2 * field_len(sizes[z]));
        rd_err_hi = rd_err_lo;
        submit_rsa_load(8, sizes[z], slot_t'(28 + z));
        wait_end(8, timed_out);
        check(!timed_out, "RSA KEY_LOAD with a bus error never ended");
        expect_status(end_status_of[8], STS_DMA_ERROR, $sformatf("RSA KEY_LOAD size %0d with a bus error", z));
        /*verilator unroll_disable*/
        for (int e = 0; e < NUM_ENGINES; e++) starts -= eng_starts[e];
        check(starts == 0, "RSA KEY_LOAD with a bus error started an engine");
        rd_err_lo = '1;
        rd_err_hi = '0;
        expect_slot_empty(slot_t'(28 + z), "RSA KEY_LOAD with a bus error");
        expect_contexts_clear("RSA KEY_LOAD with a bus error");
        rsa_load(9, sizes[z], slot_t'(28 + z), 16'h0101, STS_SUCCESS, $sformatf("RSA KEY_LOAD size %0d after a bus error", z));
      end
    end
    end_case("dispatch_rsa_load");
  endtask

  // STOPS DURING THE PROGRAM AND DURING THE SLOT WRITE
  task automatic rsa_load_stopped(input job_t tag, input logic [7:0] size, input slot_t slot, input logic in_copy,
                                  input load_stop_e stop, input string what);
    big_t fields[7];
    logic timed_out;
    int cycles;
    longint start;
    rsa_load_input(size, 8'(tag + 3), 16'h1001, fields);
    put_rsa_input(memory, size, fields);
    submit_rsa_load(tag, size, slot);
    start = cycle;
    if (in_copy) begin
      // Well into the slot write, with rows still to come
      while (!(u_dispatch.unl_ld_own && key.ld_valid && key.ld_word >= 9'd40) && cycle - start < 20000) @(posedge clk);
      check(u_dispatch.unl_ld_own, $sformatf("%s: slot write never started", what));
    end else begin
      while (eng_busy_view == '0 && cycle - start < 20000) @(posedge clk);
      check(eng_busy_view != '0, $sformatf("%s: program never started", what));
      wait_cycles(100);
    end
    case (stop)
      STOP_DISABLE: function_reset(0, 1'b0, 1'b0, cycles);
      STOP_PF_FLR: function_reset(0, 1'b1, 1'b1, cycles);
      STOP_TARGET_FLR: function_reset(TARGET_FUNC, 1'b0, 1'b1, cycles);
      STOP_TARGET_SET: function_reset_set(TARGET_SET, TARGET_SET_FLR, 1'b0, cycles);
      STOP_TARGET_DISABLED: function_reset_set(TARGET_SET, NUM_FUNCS'(1) << 5, 1'b0, cycles);
      default: begin
        @(negedge clk);
        tamper = 1'b1;
      end
    endcase
    if (stop inside {STOP_DISABLE, STOP_PF_FLR}) begin
      check(cycles < 2000, $sformatf("%s: function reset took %0d cycles", what, cycles));
      wait_cycles(2000);
      check(end_count[tag] == 0, $sformatf("%s: dropped load completed", what));
    end else if (stop == STOP_TARGET_DISABLED) begin
      // The load runs on, and the slot is cleared by command for the next load
      check(cycles < 2000, $sformatf("%s: function reset took %0d cycles", what, cycles));
      wait_end(tag, timed_out);
      check(!timed_out, $sformatf("%s never ended", what));
      expect_status(end_status_of[tag], STS_SUCCESS, what);
      check(key.slot_valid[slot] && key.slot_owner[slot] == LOAD_OWNER, $sformatf(
            "%s: slot %0d not valid after the load", what, slot));
      key_command(1'b0, slot);
    end else begin
      wait_end(tag, timed_out);
      check(!timed_out, $sformatf("%s never ended", what));
      expect_status(end_status_of[tag], (stop == STOP_TAMPER) ? STS_TAMPER : STS_KEY_REVOKED, what);
    end
    expect_slot_empty(slot, what);
    expect_contexts_clear(what);
    if (stop == STOP_TAMPER) begin
      @(negedge clk);
      tamper = 1'b0;
      /*verilator unroll_disable*/
      for (int s = 0; s < NUM_SLOTS; s++) ref_valid[s] = 1'b0;
    end
    /*verilator unroll_disable*/
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (stop == STOP_PF_FLR || (stop == STOP_TARGET_FLR && ref_owner[s][TARGET_FUNC])
          || (stop == STOP_TARGET_SET && |(ref_owner[s] & TARGET_SET_FLR))
          || (stop == STOP_TARGET_DISABLED && ref_owner[s][5]))
        ref_valid[s] = 1'b0;
    end

    // The reservation is gone, so the slot takes a new load
    rsa_load(job_t'(tag + 1), size, slot, 16'h0101, STS_SUCCESS, {what, ", load again"});
  endtask

  task automatic case_rsa_load_stops();
    logic [7:0] sizes[3] = '{8'h04, 8'h05, 8'h06};
    string stop_names[4] = '{"enable fall", "PF FLR", "tamper", "FLR of a target function"};
    begin_case();
    reset_all();
    /*verilator unroll_disable*/
    for (int z = 0; z < 3; z++) begin
      /*verilator unroll_disable*/
      for (int k = 0; k < 4; k++) begin
        /*verilator unroll_disable*/
        for (int c = 0; c < 2; c++) begin
          rsa_load_stopped(job_t'(8 * c), sizes[z], slot_t'(8 * z + 2 * k + c), 1'(c), load_stop_e'(k),
                           $sformatf("RSA KEY_LOAD size %0d, %s during the %s", z, stop_names[k], c ? "slot write" : "program"));
        end
      end
    end
    end_case("dispatch_rsa_load_stops");
  endtask

  // A SLOT IN USE BY A LOAD, AND THE PORT SHARED WITH A DIRECT LOAD
  task automatic case_rsa_load_overlap();
    big_t fields[7];
    big_t ec_key;
    logic timed_out;
    status_e st;
    int engine;
    desc_t d;
    begin_case();
    reset_all();

    // A sign and a second load on the slot while the first load runs
    rsa_load_input(8'h04, 8'h21, 16'h2001, fields);
    put_rsa_input(memory, 8'h04, fields);
    submit_rsa_load(1, 8'h04, 9);
    put_value(OPERAND_BASE, fields[0] >> 1, 256);
    d = job_desc(OP_CRT, 8'h04, 1'b1, 9, OPERAND_BASE, RESULT_BASE);
    run_job(2, TARGET_FUNC, d, st, engine);
    expect_status(st, STS_KEY_ACCESS, "sign on a slot still loading");
    check(engine == -1, "sign on a slot still loading started an engine");
    d = job_desc(OP_LOAD, 8'h04, 1'b0, 9, LOAD_BASE, '0);
    d.owner_mask = LOAD_OWNER;
    run_job(3, 0, d, st, engine);
    expect_status(st, STS_KEY_ACCESS, "second load on a slot still loading");
    check(end_count[1] == 0, "load ended before the jobs that met it");
    wait_end(1, timed_out);
    check(!timed_out, "load never ended");
    expect_status(end_status_of[1], STS_SUCCESS, "load that met a sign");
    ref_valid[9] = 1'b1;
    ref_owner[9] = LOAD_OWNER;
    ref_size[9]  = 8'h04;
    sign_from_loaded(4, 8'h04, 9, fields, "sign after the load ended");

    // A P-256 load decoded while the slot write runs waits for the port
    rsa_load_input(8'h06, 8'h33, 16'h0101, fields);
    put_rsa_input(memory, 8'h06, fields);
    ec_key = big_t'(N256) - big_t'(77);
    put_value(OPERAND_BASE + 64'h3000, ec_key, 32);
    submit_rsa_load(5, 8'h06, 12);
    while (!u_dispatch.unl_ld_req) @(posedge clk);
    d = job_desc(OP_LOAD, 8'h00, 1'b0, 13, OPERAND_BASE + 64'h3000, '0);
    d.owner_mask = 64'h2;
    end_count[6] = 0;
    submit(6, 0, d);
    wait_end(5, timed_out);
    check(!timed_out, "RSA load beside a P-256 load never ended");
    expect_status(end_status_of[5], STS_SUCCESS, "RSA load beside a P-256 load");
    wait_end(6, timed_out);
    check(!timed_out, "P-256 load beside an RSA load never ended");
    expect_status(end_status_of[6], STS_SUCCESS, "P-256 load beside an RSA load");
    ref_valid[12] = 1'b1;
    ref_owner[12] = LOAD_OWNER;
    ref_size[12]  = 8'h06;
    ref_valid[13] = 1'b1;
    ref_owner[13] = 64'h2;
    ref_size[13]  = 8'h00;
    sign_from_loaded(7, 8'h06, 12, fields, "sign from the RSA slot loaded beside a P-256 load");
    ec_job(8, OP_SIGN, 8'h00, 1'b1, 13, ec_key);
    end_case("dispatch_rsa_load_overlap");
  endtask
