// Unit testbench of msl_dma: one case per run, chosen with +case=<name>
`timescale 1ns / 1ps
module tb_dma;
  import msl_pkg::*;
  import dma_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Cycle watchdog: every case ends far sooner, so reaching it means a hang
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  longint watchdog_count = 0;
  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == WATCHDOG_CYCLES) begin
      $display("TEST dma_%s FAIL watchdog, no finish after %0d cycles", case_name, WATCHDOG_CYCLES);
      $finish;
    end
  end

  dma_axi_if axi (.clk(clk));
  msl_dma_rd_if desc_rd ();
  msl_dma_rd_if stage_rd ();
  msl_dma_wr_if cpl_wr ();
  msl_dma_wr_if unload_wr ();
  msl_fnrst_if fnrst ();

  msl_dma dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .desc_rd      (desc_rd),
      .stage_rd     (stage_rd),
      .cpl_wr       (cpl_wr),
      .unload_wr    (unload_wr),
      .fnrst        (fnrst),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_awid   (axi.awid),
      .m_axi_awaddr (axi.awaddr),
      .m_axi_awlen  (axi.awlen),
      .m_axi_awsize (axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awuser (axi.awuser),
      .m_axi_wvalid (axi.wvalid),
      .m_axi_wready (axi.wready),
      .m_axi_wdata  (axi.wdata),
      .m_axi_wstrb  (axi.wstrb),
      .m_axi_wlast  (axi.wlast),
      .m_axi_bvalid (axi.bvalid),
      .m_axi_bready (axi.bready),
      .m_axi_bid    (axi.bid),
      .m_axi_bresp  (axi.bresp),
      .m_axi_arvalid(axi.arvalid),
      .m_axi_arready(axi.arready),
      .m_axi_arid   (axi.arid),
      .m_axi_araddr (axi.araddr),
      .m_axi_arlen  (axi.arlen),
      .m_axi_arsize (axi.arsize),
      .m_axi_arburst(axi.arburst),
      .m_axi_aruser (axi.aruser),
      .m_axi_rvalid (axi.rvalid),
      .m_axi_rready (axi.rready),
      .m_axi_rid    (axi.rid),
      .m_axi_rdata  (axi.rdata),
      .m_axi_rresp  (axi.rresp),
      .m_axi_rlast  (axi.rlast)
  );

  // ENVIRONMENT
  rng_t rng;
  report_t rep;
  mem_model mem;
  rd_client desc;
  rd_client stage;
  wr_client cpl;
  wr_client unload;
  string case_name;

  bit fn_valid;
  bit [NUM_FUNCS-1:0] fn_funcs;  // set on the reset bus
  bit fn_all;
  bit fn_seen;
  bit fn_acked;
  longint fn_start;
  longint fn_worst = 0;  // longest request to ack
  int fn_sets = 0;
  bit [NUM_FUNCS-1:0] forbidden;  // functions whose bursts must not appear after their reset ack
  longint unsigned next_free;

  function automatic bit [NUM_FUNCS-1:0] set_funcs();
    return fn_all ? '1 : fn_funcs;
  endfunction

  task automatic tick_steps();
    bit kill_rise;
    @(negedge clk);
    mem.drive();
    desc.drive();
    stage.drive();
    cpl.drive();
    unload.drive();
    fnrst.valid = fn_valid;
    fnrst.funcs = set_funcs();
    fnrst.all   = fn_all;
    fnrst.flr   = set_funcs();
    #1;
    kill_rise = fn_valid && !fn_seen;
    fn_seen = fn_valid;
    mem.kill_active = fn_valid;
    mem.kill_funcs = set_funcs();
    if (kill_rise) begin
      mem.kill_cycle = mem.cycle;
      mem.mark_optional(set_funcs());
      fn_start = mem.cycle;
    end
    if (forbidden != '0) begin
      if (axi.arvalid && forbidden[axi.aruser]) begin
        rep.fail($sformatf("AR of reset function %0d after its ack", axi.aruser));
      end
      if (axi.awvalid && forbidden[axi.awuser]) begin
        rep.fail($sformatf("AW of reset function %0d after its ack", axi.awuser));
      end
    end
    mem.sample();
    desc.sample(kill_rise, fn_valid, set_funcs());
    stage.sample(kill_rise, fn_valid, set_funcs());
    cpl.sample(kill_rise, fn_valid, set_funcs());
    unload.sample(kill_rise, fn_valid, set_funcs());
    if (fnrst.ack) begin
      if (!fn_valid) rep.fail("ack without a reset request");
      /*verilator unroll_disable*/
      for (int func = 0; func < NUM_FUNCS; func++) begin
        if (set_funcs()[func] && mem.writes_open_user[func] != 0) begin
          rep.fail($sformatf(
                   "reset ack with %0d write bursts of function %0d awaiting B",
                   mem.writes_open_user[func],
                   func
                   ));
        end
      end
      $display("function reset set acknowledged %0d cycles after the request", mem.cycle - fn_start);
      if (mem.cycle - fn_start > fn_worst) fn_worst = mem.cycle - fn_start;
      fn_sets++;
      fn_acked = 1;
      fn_valid = 0;
      forbidden |= set_funcs();
    end
    if (fn_valid && mem.cycle - fn_start > 2000) begin
      rep.fail("no reset ack within 2,000 cycles");
      fn_valid = 0;
    end
  endtask

  // The cycle's steps run in a process of their own and tick only hands them over,
  // so Verilator compiles them once instead of inlining them at every call.
  int ticks_asked = 0;
  int ticks_done = 0;

  initial begin
    forever begin
      wait (ticks_asked != ticks_done);
      tick_steps();
      ticks_done++;
    end
  end

  task automatic tick();
    ticks_asked++;
    wait (ticks_done == ticks_asked);
  endtask

  task automatic run(int cycles);
    repeat (cycles) tick();
  endtask

  function automatic bit all_idle();
    return desc.idle() && stage.idle() && cpl.idle() && unload.idle() && mem.idle();
  endfunction

  task automatic drain(int limit);
    int waited = 0;
    while (!all_idle() && waited < limit) begin
      tick();
      waited++;
    end
    run(50);
    if (!all_idle()) rep.fail("traffic did not drain");
    /*verilator unroll_disable*/
    for (int id = 0; id < NUM_IDS; id++) begin
      if (stage_rd.id_busy[id]) rep.fail($sformatf("id_busy[%0d] high after the traffic", id));
    end
    mem.check_end();
  endtask

  // REGIONS
  // Fields sit at least 64 bytes apart so guard bytes never belong to another field
  function automatic longint unsigned place(int bytes, bit span_page, bit aligned);
    longint unsigned start;
    if (span_page && bytes > 1) begin
      longint unsigned page_end = (next_free + 64 + 64'(bytes) + PAGE) & ~(PAGE - 1);
      start = page_end - 64'(rng.range(1, bytes - 1));
    end else if (aligned) begin
      start = (next_free + 63) & ~64'h3F;
    end else begin
      start = next_free + 64'(rng.range(0, 63));
    end
    next_free = ((start + 64'(bytes) + 127) & ~64'h3F);
    return start;
  endfunction

  function automatic int field_size();
    int pick = rng.range(0, 99);
    if (pick < 25) return rng.range(1, 16);
    if (pick < 65) return rng.range(17, 128);
    return rng.range(129, 512);
  endfunction

  function automatic request_t make_field(int id, int func, int bad_pct);
    request_t r = new();
    r.bytes = field_size();
    r.addr = place(r.bytes, rng.chance(20), 0);
    r.func = func;
    r.id = id;
    r.raw = 0;
    if (bad_pct > 0) begin
      /*verilator unroll_disable*/
      for (longint unsigned beat = r.first_beat(); beat <= r.last_beat(); beat += 16) begin
        if (rng.chance(bad_pct)) mem.bad[beat] = 1;
      end
    end
    return r;
  endfunction

  function automatic request_t make_raw(int bytes, int func);
    request_t r = new();
    r.bytes = bytes;
    r.addr = place(bytes, 0, 1) + 64'(bytes == 16 ? 16 * rng.range(0, 3) : 0);
    r.func = func;
    r.id = 0;
    r.raw = 1;
    return r;
  endfunction

  // CASES
  task automatic case_read_fields();
    repeat (1500) stage.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
    drain(400000);
    if (stage.requests_done != 1500)
      rep.fail($sformatf("%0d of 1500 reads done", stage.requests_done));
  endtask

  task automatic case_write_fields();
    repeat (1500) unload.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
    drain(400000);
    if (unload.requests_done != 1500) begin
      rep.fail($sformatf("%0d of 1500 writes done", unload.requests_done));
    end
  endtask

  task automatic case_raw_mixed();
    /*verilator unroll_disable*/
    for (int n = 0; n < 400; n++) begin
      desc.pending.push_back(make_raw(DESC_BYTES, rng.range(0, 63)));
      cpl.pending.push_back(make_raw(CPL_BYTES, rng.range(0, 63)));
      stage.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
      unload.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
    end
    drain(200000);
    if (desc.requests_done != 400 || cpl.requests_done != 400 || stage.requests_done != 400 ||
        unload.requests_done != 400) begin
      rep.fail($sformatf(
               "done: %0d descriptors, %0d completions, %0d reads, %0d writes",
               desc.requests_done,
               cpl.requests_done,
               stage.requests_done,
               unload.requests_done
               ));
    end
  endtask

  task automatic case_errors();
    int read_errs = 0;
    /*verilator unroll_disable*/
    for (int n = 0; n < 600; n++) begin
      stage.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 6));
      unload.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 6));
    end
    foreach (stage.pending[index]) begin
      stage.expect_words(stage.pending[index]);
      foreach (stage.pending[index].errs[k]) read_errs += stage.pending[index].errs[k];
    end
    drain(200000);
    if (stage.requests_done != 600 || unload.requests_done != 600) begin
      rep.fail($sformatf("done: %0d reads, %0d writes", stage.requests_done, unload.requests_done));
    end
    if (read_errs == 0 || unload.errors_seen == 0) begin
      rep.fail("no error was injected");
    end
    $display("words with data_err: %0d, write responses with rsp_err: %0d", read_errs,
             unload.errors_seen);
  endtask

  task automatic case_void();
    int voids = 0;
    /*verilator unroll_disable*/
    for (int n = 0; n < 1200; n++) begin
      stage.pending.push_back(make_field(rng.range(1, 4), rng.range(0, 63), 0));
    end
    /*verilator unroll_disable*/
    for (int n = 0; n < 200; n++) desc.pending.push_back(make_raw(DESC_BYTES, rng.range(0, 63)));
    while (!(stage.idle() && desc.idle()) && mem.cycle < 400000) begin
      run(rng.range(20, 120));
      begin
        int id = rng.range(1, 4);
        if (stage.open[id].size() > 0 && !stage.void_now) begin
          stage.void_now = 1;
          stage.void_id  = id;
          voids++;
        end
      end
    end
    drain(20000);
    $display("voids: %0d, voided requests passed over: %0d", voids, stage.voided_requests);
    if (voids < 10) rep.fail($sformatf("only %0d voids issued", voids));
  endtask

  task automatic case_flr();
    int funcs[4] = '{2, 5, 9, 12};
    /*verilator unroll_disable*/
    for (int n = 0; n < 300; n++) begin
      desc.pending.push_back(make_raw(DESC_BYTES, funcs[rng.range(0, 3)]));
      cpl.pending.push_back(make_raw(CPL_BYTES, funcs[rng.range(0, 3)]));
      stage.pending.push_back(make_field(rng.range(1, 8), funcs[rng.range(0, 3)], 0));
      unload.pending.push_back(make_field(rng.range(1, 8), funcs[rng.range(0, 3)], 0));
    end
    mem.w_ready_pct = 30;
    /*verilator unroll_disable*/
    for (int round = 1; round < 4; round++) begin
      int target = funcs[round];
      int waited = 0;
      run(200);
      while (!(mem.reads_open_user[target] > 0 && mem.writes_open_user[target] > 1 && axi.wvalid)
             && waited < 5000) begin
        tick();
        waited++;
      end
      if (waited >= 5000) rep.fail("no moment with reads and writes of the function outstanding");
      $display("reset of function %0d with %0d reads and %0d writes outstanding", target,
               mem.reads_open_user[target], mem.writes_open_user[target]);
      reset_set(64'd1 << target);
    end
    drain(200000);
    $display("write beats sent with zero strobes: %0d", mem.zeroed_beats);
    if (mem.zeroed_beats == 0) rep.fail("no write beat was sent with zero strobes");
    $display("completion writes of a reset function answered: %0d", cpl.voided_answers);
    if (cpl.voided_answers == 0) rep.fail("no completion write of a reset function was in flight");
  endtask

  // Completion writes of a function reset while some await their B and one
  // waits at its request. Every accepted request gets exactly one response,
  // and none is accepted while its function is being reset.
  task automatic case_flr_cpl();
    int caught = 0;
    mem.w_ready_pct = 30;
    /*verilator unroll_disable*/
    for (int target = 10; target < 17; target++) begin
      int waited = 0;
      /*verilator unroll_disable*/
      for (int n = 0; n < 12; n++) cpl.pending.push_back(make_raw(CPL_BYTES, (n % 3 == 2) ? 20 : target));
      run(rng.range(5, 30));
      while (!(mem.writes_open_user[target] > 0 && cpl.presenting && cpl.cur.func == target) &&
             waited < 3000) begin
        tick();
        waited++;
      end
      if (waited < 3000) caught++;
      reset_set(64'd1 << target);
      drain(20000);
    end
    $display("resets with a request waiting and a write open: %0d of 7, answered writes of reset functions: %0d",
             caught, cpl.voided_answers);
    if (cpl.voided_answers == 0) rep.fail("no completion write of a reset function was in flight");
    if (caught == 0) rep.fail("no reset met a waiting completion request");
  endtask

  // Completion writes answered with DECERR and SLVERR among clean ones, beside result writes.
  // Beats with address bit 4 set answer DECERR, the others SLVERR.
  task automatic case_cpl_errors();
    int decerr_writes = 0;
    int slverr_writes = 0;
    /*verilator unroll_disable*/
    for (int n = 0; n < 120; n++) begin
      request_t r = make_raw(CPL_BYTES, rng.range(0, 63));
      case (n % 4)
        0: begin
          r.addr[4] = 1'b1;
          mem.bad[r.first_beat()] = 1;
          decerr_writes++;
        end
        1: begin
          r.addr[4] = 1'b0;
          mem.bad[r.first_beat()] = 1;
          slverr_writes++;
        end
        default: ;
      endcase
      cpl.pending.push_back(r);
      unload.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
    end
    drain(100000);
    if (cpl.requests_done != 120 || unload.requests_done != 120) begin
      rep.fail($sformatf("done: %0d completions, %0d writes", cpl.requests_done,
                         unload.requests_done));
    end
    $display("completion writes answered DECERR %0d, SLVERR %0d, with rsp_err %0d",
             mem.qm_b_resps[AXI_RESP_DECERR], mem.qm_b_resps[AXI_RESP_SLVERR], cpl.errors_seen);
    if (mem.qm_b_resps[AXI_RESP_DECERR] != decerr_writes ||
        mem.qm_b_resps[AXI_RESP_SLVERR] != slverr_writes) begin
      rep.fail($sformatf("%0d DECERR and %0d SLVERR placed", decerr_writes, slverr_writes));
    end
    if (cpl.errors_seen != decerr_writes + slverr_writes) begin
      rep.fail($sformatf("rsp_err on %0d completion writes", cpl.errors_seen));
    end
    if (unload.errors_seen != 0) rep.fail("rsp_err on a result write to clean memory");
  endtask

  // One set on the reset bus, held until the ack
  task automatic reset_set(bit [NUM_FUNCS-1:0] funcs);
    fn_funcs = funcs;
    fn_valid = 1;
    fn_acked = 0;
    while (!fn_acked && mem.cycle < 400000) tick();
    fn_all = 0;
    tick();
  endtask

  // Slow memory with reads and writes of several functions outstanding, reset
  // in sets of two and three functions. Function 50 is in no set, and its
  // traffic must drain.
  task automatic case_flr_set();
    int funcs[7] = '{3, 8, 17, 30, 41, 63, 50};
    bit [NUM_FUNCS-1:0] sets[3];
    sets[0] = (64'd1 << 8) | (64'd1 << 30);
    sets[1] = (64'd1 << 3) | (64'd1 << 17) | (64'd1 << 63);
    sets[2] = (64'd1 << 41) | (64'd1 << 8);
    /*verilator unroll_disable*/
    for (int n = 0; n < 300; n++) begin
      desc.pending.push_back(make_raw(DESC_BYTES, funcs[rng.range(0, 6)]));
      cpl.pending.push_back(make_raw(CPL_BYTES, funcs[rng.range(0, 6)]));
      stage.pending.push_back(make_field(rng.range(1, 8), funcs[rng.range(0, 6)], 0));
      unload.pending.push_back(make_field(rng.range(1, 8), funcs[rng.range(0, 6)], 0));
    end
    mem.min_latency = 150;
    mem.max_latency = 400;
    mem.w_ready_pct = 30;
    run(300);
    /*verilator unroll_disable*/
    for (int round = 0; round < 3; round++) begin
      int waited = 0;
      int reads = 0;
      int writes = 0;
      while (waited < 5000) begin
        reads  = 0;
        writes = 0;
        /*verilator unroll_disable*/
        for (int func = 0; func < NUM_FUNCS; func++) begin
          if (sets[round][func]) begin
            reads += mem.reads_open_user[func];
            writes += mem.writes_open_user[func];
          end
        end
        if (reads > 1 && writes > 1 && axi.wvalid) break;
        tick();
        waited++;
      end
      if (waited >= 5000) rep.fail("no moment with reads and writes of the set outstanding");
      $display("set %h with %0d reads and %0d writes outstanding", sets[round], reads, writes);
      reset_set(sets[round]);
    end

    // The last set's functions ask again in the first cycle after its ack
    forbidden = '0;
    /*verilator unroll_disable*/
    for (int n = 0; n < 20; n++) begin
      desc.pending.push_back(make_raw(DESC_BYTES, (n % 2 == 0) ? 41 : 8));
      cpl.pending.push_back(make_raw(CPL_BYTES, (n % 2 == 0) ? 8 : 41));
      stage.pending.push_back(make_field(rng.range(1, 8), (n % 2 == 0) ? 41 : 8, 0));
      unload.pending.push_back(make_field(rng.range(1, 8), (n % 2 == 0) ? 8 : 41, 0));
    end
    drain(400000);
    $display("write beats sent with zero strobes: %0d", mem.zeroed_beats);
    if (mem.zeroed_beats == 0) rep.fail("no write beat was sent with zero strobes");
    $display("FIGURE reset set acknowledge at most %0d cycles over %0d sets (memory latency 150 to 400 cycles)",
             fn_worst, fn_sets);
  endtask

  // Fresh memory and client models for the traffic after a block reset
  task automatic renew_models();
    mem = new(axi, rng, rep);
    desc = new("desc_rd", desc_rd, mem, rng, rep);
    stage = new("stage_rd", stage_rd, mem, rng, rep);
    cpl = new("cpl_wr", cpl_wr, mem, rng, rep);
    cpl.answers_voided = 1;
    unload = new("unload_wr", unload_wr, mem, rng, rep);
  endtask

  function automatic bit axi_handshake_open();
    return axi.arvalid || axi.awvalid || axi.wvalid || axi.rready || axi.bready;
  endfunction

  // BLOCK RESET IN MID-TRAFFIC
  // rst_n falls with reads and writes outstanding. Every AXI valid and ready
  // is low while it is low, and traffic offered in the first cycle after it
  // rises completes against fresh memory and client models.
  task automatic case_reset_mid();
    /*verilator unroll_disable*/
    for (int n = 0; n < 100; n++) begin
      desc.pending.push_back(make_raw(DESC_BYTES, rng.range(0, 63)));
      cpl.pending.push_back(make_raw(CPL_BYTES, rng.range(0, 63)));
      stage.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
      unload.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
    end
    run(rng.range(300, 600));
    if (mem.reads_open == 0 || mem.writes_open == 0) rep.fail("nothing outstanding at the reset");
    $display("rst_n falls with %0d reads and %0d writes outstanding", mem.reads_open,
             mem.writes_open);

    renew_models();
    rst_n = 1'b0;
    repeat (3) begin
      tick();
      if (axi_handshake_open()) rep.fail("AXI valid or ready high during rst_n");
      if (desc_rd.req_ready || stage_rd.req_ready || cpl_wr.req_ready || unload_wr.req_ready ||
          desc_rd.data_valid || stage_rd.data_valid || cpl_wr.rsp_valid || unload_wr.rsp_valid) begin
        rep.fail("client ready or valid high during rst_n");
      end
    end
    rst_n = 1'b1;
    /*verilator unroll_disable*/
    for (int n = 0; n < 50; n++) begin
      desc.pending.push_back(make_raw(DESC_BYTES, rng.range(0, 63)));
      cpl.pending.push_back(make_raw(CPL_BYTES, rng.range(0, 63)));
      stage.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
      unload.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
    end
    drain(200000);
    if (desc.requests_done != 50 || cpl.requests_done != 50 || stage.requests_done != 50 ||
        unload.requests_done != 50) begin
      rep.fail($sformatf(
               "after rst_n: %0d descriptors, %0d completions, %0d reads, %0d writes of 50 each",
               desc.requests_done,
               cpl.requests_done,
               stage.requests_done,
               unload.requests_done
               ));
    end
  endtask

  // BLOCK RESET AGAINST A HELD VALID
  // The memory holds AR, AW or W ready low until the valid shows. Then rst_n falls just after
  // a clock edge, as from the chip's reset synchronizer, and the memory raises every ready in
  // that cycle. Nothing may be taken in it, and the fresh models would report a burst or beat
  // that was.
  task automatic case_reset_held();
    string channels[3] = '{"AR", "AW", "W"};
    /*verilator unroll_disable*/
    for (int channel = 0; channel < 3; channel++) begin
      int waited = 0;
      bit held = 0;
      mem.ar_ready_pct = (channel == 0) ? 0 : 100;
      mem.aw_ready_pct = (channel == 1) ? 0 : 100;
      mem.w_ready_pct  = (channel == 2) ? 0 : 100;
      if (channel == 0) stage.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
      else cpl.pending.push_back(make_raw(CPL_BYTES, rng.range(0, 63)));
      while (!held && waited < 500) begin
        tick();
        waited++;
        held = (channel == 0) ? axi.arvalid : ((channel == 1) ? axi.awvalid : axi.wvalid);
      end
      if (!held) rep.fail($sformatf("%s valid never shown against a low ready", channels[channel]));
      run(3);

      renew_models();
      mem.ar_ready_pct = 100;
      mem.aw_ready_pct = 100;
      mem.w_ready_pct  = 100;
      @(posedge clk);
      #1;
      rst_n = 1'b0;
      tick();
      if (axi_handshake_open()) begin
        rep.fail($sformatf(
                 "%s held: AXI valid or ready high in the first cycle of rst_n low", channels[channel]
                 ));
      end
      run(2);
      rst_n = 1'b1;

      /*verilator unroll_disable*/
      for (int n = 0; n < 10; n++) begin
        desc.pending.push_back(make_raw(DESC_BYTES, rng.range(0, 63)));
        cpl.pending.push_back(make_raw(CPL_BYTES, rng.range(0, 63)));
        stage.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
        unload.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
      end
      drain(50000);
      if (desc.requests_done != 10 || cpl.requests_done != 10 || stage.requests_done != 10 ||
          unload.requests_done != 10) begin
        rep.fail($sformatf("%s held: traffic after rst_n did not complete", channels[channel]));
      end
    end
  endtask

  // A VF set, then a PF set one cycle after its ack, with slow memory
  task automatic case_flr_set_pf();
    /*verilator unroll_disable*/
    for (int n = 0; n < 80; n++) begin
      desc.pending.push_back(make_raw(DESC_BYTES, rng.range(0, 63)));
      cpl.pending.push_back(make_raw(CPL_BYTES, rng.range(0, 63)));
      stage.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
      unload.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
    end
    mem.min_latency = 150;
    mem.max_latency = 400;
    mem.w_ready_pct = 30;
    run(700);
    reset_set((64'd1 << 5) | (64'd1 << 6) | (64'd1 << 40));
    fn_all = 1;
    reset_set('0);
    drain(100000);
    $display("write beats sent with zero strobes: %0d", mem.zeroed_beats);
    $display("FIGURE reset set acknowledge at most %0d cycles over %0d sets (memory latency 150 to 400 cycles)",
             fn_worst, fn_sets);
  endtask

  task automatic case_flr_all();
    /*verilator unroll_disable*/
    for (int n = 0; n < 60; n++) begin
      desc.pending.push_back(make_raw(DESC_BYTES, rng.range(0, 63)));
      cpl.pending.push_back(make_raw(CPL_BYTES, rng.range(0, 63)));
      stage.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
      unload.pending.push_back(make_field(rng.range(1, 8), rng.range(0, 63), 0));
    end
    run(600);
    fn_all   = 1;
    reset_set('0);
    drain(50000);
    $display("write beats sent with zero strobes: %0d", mem.zeroed_beats);
  endtask

  task automatic case_outstanding();
    mem.min_latency = 150;
    mem.max_latency = 200;
    mem.ar_ready_pct = 100;
    mem.aw_ready_pct = 100;
    mem.w_ready_pct = 100;
    stage.ready_pct = 100;
    stage.present_pct = 100;
    unload.present_pct = 100;
    unload.data_pct = 100;
    /*verilator unroll_disable*/
    for (int n = 0; n < 64; n++) begin
      request_t r = new();
      r.bytes = 16;
      r.addr = place(16, 0, 1);
      r.func = n % 64;
      r.id = 1 + n % 8;
      stage.pending.push_back(r);
    end
    /*verilator unroll_disable*/
    for (int n = 0; n < 32; n++) begin
      request_t r = new();
      r.bytes = 16;
      r.addr = place(16, 0, 1);
      r.func = n % 64;
      r.id = 1 + n % 8;
      unload.pending.push_back(r);
    end
    drain(100000);
    $display("FIGURE reads outstanding at most %0d (limit %0d)", mem.max_reads_open, AXI_MAX_READS);
    $display("FIGURE writes outstanding at most %0d (limit %0d)", mem.max_writes_open,
             AXI_MAX_WRITES);
    if (mem.max_reads_open != AXI_MAX_READS) begin
      rep.fail($sformatf(
               "%0d reads outstanding at most, %0d required", mem.max_reads_open, AXI_MAX_READS));
    end
    if (mem.max_writes_open != AXI_MAX_WRITES) begin
      rep.fail($sformatf(
               "%0d writes outstanding at most, %0d required", mem.max_writes_open, AXI_MAX_WRITES
               ));
    end
  endtask

  // MAIN
  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("case=%s", case_name)) case_name = "read_fields";
    rng = new(longint'(seed) * 1000003 + case_name.len());
    rep = new();
    mem = new(axi, rng, rep);
    desc = new("desc_rd", desc_rd, mem, rng, rep);
    stage = new("stage_rd", stage_rd, mem, rng, rep);
    cpl = new("cpl_wr", cpl_wr, mem, rng, rep);
    cpl.answers_voided = 1;
    unload = new("unload_wr", unload_wr, mem, rng, rep);
    forbidden = '0;
    next_free = 64'h0000_0001_FFFF_0000;

    rst_n = 1'b0;
    fnrst.valid = 1'b0;
    fnrst.funcs = '0;
    fnrst.all = 1'b0;
    fnrst.flr = '0;
    repeat (2) tick();
    if (desc_rd.req_ready === 1'bx || stage_rd.data_valid !== 1'b0) begin
      rep.fail("outputs unknown or active in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;

    case (case_name)
      "read_fields":  case_read_fields();
      "write_fields": case_write_fields();
      "raw_mixed":    case_raw_mixed();
      "errors":       case_errors();
      "void":         case_void();
      "flr":          case_flr();
      "flr_all":      case_flr_all();
      "flr_cpl":      case_flr_cpl();
      "flr_set":      case_flr_set();
      "flr_set_pf":   case_flr_set_pf();
      "reset_mid":    case_reset_mid();
      "reset_held":   case_reset_held();
      "outstanding":  case_outstanding();
      "cpl_errors":   case_cpl_errors();
      default:        rep.fail($sformatf("unknown case %s", case_name));
    endcase

    if (rep.errors == 0) $display("TEST dma_%s PASS", case_name);
    else $display("TEST dma_%s FAIL %0d errors, first: %s", case_name, rep.errors, rep.first);
    $finish;
  end

endmodule
