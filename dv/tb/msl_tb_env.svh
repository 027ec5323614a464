// TEST ENVIRONMENT
class msl_tb_env;
  virtual msl_tb_if vif;
  msl_tb_rng rng;
  msl_tb_axi_mem mem;
  msl_tb_axil axil;
  msl_tb_endpoint ep;
  msl_tb_entropy ent;
  msl_tb_scoreboard sb;
  msl_tb_model model;
  msl_tb_host host;

  string test_name;
  int seed = 1;
  longint max_cycles = 3_000_000;
  string out_dir = ".";
  int num_engines = 4;

  longint cycle;
  bit rst_n_drive;
  bit rst_prev;
  longint release_cycle = -1;
  longint reset_fall_cycle;
  bit in_reset_now;
  bit consumer_running;
  int reset_port_errors;

  function new(virtual msl_tb_if vif);
    msl_ossl_pkg::p256_t order;
    this.vif = vif;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    void'($value$plusargs("OUT=%s", out_dir));
    rng = new(64'(seed) * 64'h1000_0001 + 64'(test_name.len()));
    if (msl_ossl_pkg::p256_order(order) != 0)
      msl_tb_report::error("no P-256 order from the reference library");
    P256_N = order;
    mem = new(vif, rng);
    axil = new(vif, rng);
    ep = new(vif, rng);
    ent = new(vif, rng);
    sb = new(mem, ep, ent);
    sb.axil = axil;
    model = new();
    host = new(vif, rng, axil, mem, sb, model);
    if ($test$plusargs("TRACE")) begin
      mem.trace  = 1;
      axil.trace = 1;
    end
  endfunction

  // CYCLE LOOP
  // Agents drive at the falling edge and sample one time step later, so every
  // handshake they see is the one the design sees at the next rising edge.
  task clock_loop();
    forever begin
      bit agents_in_reset;
      @(negedge vif.clk);
      cycle++;
      msl_tb_report::cycle = cycle;
      agents_in_reset = !rst_prev;
      mem.drive(cycle, agents_in_reset);
      axil.drive(cycle, agents_in_reset, rst_prev);
      ep.drive(cycle, agents_in_reset, !rst_n_drive);
      ent.drive(cycle, agents_in_reset);
      sb.step(cycle);
      if (rst_n_drive && !vif.rst_n) release_cycle = cycle;
      if (!rst_n_drive && vif.rst_n) reset_fall_cycle = cycle;
      vif.rst_n = rst_n_drive;
      if (release_cycle == cycle) ep.on_release(cycle);
      #1;
      in_reset_now = !vif.rst_n;
      if (in_reset_now) check_ports_in_reset();
      mem.sample(in_reset_now);
      axil.sample(in_reset_now);
      ep.sample(cycle, in_reset_now);
      ent.sample(in_reset_now);
      rst_prev = vif.rst_n;
      // A dead register port or a flood of errors ends the run early.
      if (axil.timeouts > 4 || msl_tb_report::errors > 300) begin
        msl_tb_report::error("too many errors, test stopped");
        finish();
      end
      if (cycle > max_cycles) begin
        msl_tb_report::error($sformatf("test ran past %0d cycles", max_cycles));
        finish();
      end
    end
  endtask

  // PORTS IN RESET
  // Checked in every cycle of rst_n low. The agents take no transfer in
  // reset, so a handshake made there is reported here or not at all.
  function void check_ports_in_reset();
    string high = "";
    string taken = "";
    if (vif.s_axil_awready) high = {high, " s_axil_awready"};
    if (vif.s_axil_wready) high = {high, " s_axil_wready"};
    if (vif.s_axil_arready) high = {high, " s_axil_arready"};
    if (vif.s_axil_bvalid) high = {high, " s_axil_bvalid"};
    if (vif.s_axil_rvalid) high = {high, " s_axil_rvalid"};
    if (vif.m_axi_awvalid) high = {high, " m_axi_awvalid"};
    if (vif.m_axi_wvalid) high = {high, " m_axi_wvalid"};
    if (vif.m_axi_arvalid) high = {high, " m_axi_arvalid"};
    if (vif.m_axi_rready) high = {high, " m_axi_rready"};
    if (vif.m_axi_bready) high = {high, " m_axi_bready"};
    if (vif.irq_valid) high = {high, " irq_valid"};
    if (vif.flr_done != 0) high = {high, $sformatf(" flr_done=%h", vif.flr_done)};
    if (vif.entropy_ready) high = {high, " entropy_ready"};
    if (high == "") return;

    if (vif.s_axil_awvalid && vif.s_axil_awready) taken = {taken, " AXI-Lite AW"};
    if (vif.s_axil_wvalid && vif.s_axil_wready) taken = {taken, " AXI-Lite W"};
    if (vif.s_axil_arvalid && vif.s_axil_arready) taken = {taken, " AXI-Lite AR"};
    if (vif.s_axil_bvalid && vif.s_axil_bready) taken = {taken, " AXI-Lite B"};
    if (vif.s_axil_rvalid && vif.s_axil_rready) taken = {taken, " AXI-Lite R"};
    if (vif.m_axi_awvalid && vif.m_axi_awready) taken = {taken, " AW"};
    if (vif.m_axi_wvalid && vif.m_axi_wready) taken = {taken, " W"};
    if (vif.m_axi_arvalid && vif.m_axi_arready) taken = {taken, " AR"};
    if (vif.m_axi_rvalid && vif.m_axi_rready) taken = {taken, " R"};
    if (vif.m_axi_bvalid && vif.m_axi_bready) taken = {taken, " B"};
    if (vif.irq_valid && vif.irq_ready) taken = {taken, " irq"};
    if (vif.entropy_valid && vif.entropy_ready) taken = {taken, " entropy"};
    reset_port_errors++;
    msl_tb_report::error($sformatf(
                         "cycle %0d of rst_n low, high:%s, handshake:%s",
                         cycle - reset_fall_cycle + 1,
                         high,
                         (taken == "") ? " none" : taken
                         ));
  endfunction

  task cycles(int count);
    host.cycles(count);
  endtask

  // RESET
  // Requests given here are queued during reset and go out in the first cycle
  // after it. The scoreboard is cleared one cycle after rst_n is driven low,
  // because the agents still report the handshakes of the last edge before
  // it, such as an interrupt or a completion write. Requests that the
  // consumer queued in that cycle are dropped with the rest.
  task reset_dut(int low_cycles, msl_tb_axil_req first[$] = {});
    rst_n_drive = 0;
    axil.abort_all();
    cycles(1);
    axil.abort_all();
    sb.reset();
    model.reset();
    host.reset();
    cycles((low_cycles > 1) ? low_cycles - 1 : 0);
    foreach (first[i]) axil.push(first[i]);
    rst_n_drive = 1;
  endtask

  // Wait for the scrub after reset and return its length
  task wait_ready(output int taken);
    bit [31:0] value;
    longint start = release_cycle;
    do begin
      host.read(reg_addr(0, REG_BLOCK_STATUS), value);
    end while (!value[0] && cycle - start < 4000);
    taken = int'(cycle - start);
    if (!value[0]) msl_tb_report::error("BLOCK_STATUS.READY did not rise");
  endtask

  int ready_cycles;  // release of reset to READY, last start

  task start(int low_cycles = 8);
    int taken;
    reset_dut(low_cycles);
    wait_ready(taken);
    ready_cycles = taken;
    if (taken > 1024 + 16)
      msl_tb_report::error($sformatf("READY rose %0d cycles after reset", taken));
    if (!consumer_running) begin
      consumer_running = 1;
      fork
        host.consumer();
      join_none
    end
  endtask

  // Let the block drain, then close the test
  task drain(int quiet_cycles = 200);
    cycles(quiet_cycles);
    sb.final_checks();
  endtask

  function void finish();
    if (msl_tb_report::errors == 0) $display("TEST top_%s PASS", test_name);
    else
      $display(
          "TEST top_%s FAIL %0d errors, first: %s",
          test_name,
          msl_tb_report::errors,
          msl_tb_report::first_error
      );
    $display("INFO  cycles %0d, AXI reads outstanding at most %0d, writes %0d", cycle,
             mem.max_rd_seen, mem.max_wr_seen);
    $finish;
  endfunction

  virtual task body();
    msl_tb_report::error($sformatf("unknown test '%s'", test_name));
  endtask

  task run_test();
    vif.rst_n   = 0;
    rst_n_drive = 0;
    fork
      clock_loop();
    join_none
    body();
    finish();
  endtask
endclass
