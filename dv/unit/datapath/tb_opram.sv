// Unit bench of msl_opram: random traffic on three engine ports and staging, checked against a reference memory
module tb_opram;
  import msl_pkg::*;

  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned LANES = CTX_BANKS;
  localparam int unsigned NUM_PORTS = 3;

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [LANES-1:0][WORD_BITS-1:0] slice_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic engine_ctx = 1'b0;
  always #5 clk = !clk;

  msl_ram_port_if #(.WORD_BITS(WORD_BITS)) port[NUM_PORTS] ();

  logic st_wr_valid;
  logic st_wr_ctx;
  ctx_addr_t st_wr_addr;
  logic [LANES-1:0] st_wr_mask;
  slice_t st_wr_data;
  logic st_rd_valid;
  logic st_rd_ctx;
  ctx_addr_t st_rd_addr;
  slice_t st_rd_data;
  logic [NUM_CTX-1:0] zeroize;
  logic [NUM_CTX-1:0] zeroize_done;

  msl_opram #(
      .WORD_BITS(WORD_BITS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .engine_ctx  (engine_ctx),
      .mul_port    (port[0].ram),
      .as_port     (port[1].ram),
      .sc_port     (port[2].ram),
      .st_wr_valid (st_wr_valid),
      .st_wr_ctx   (st_wr_ctx),
      .st_wr_addr  (st_wr_addr),
      .st_wr_mask  (st_wr_mask),
      .st_wr_data  (st_wr_data),
      .st_rd_valid (st_rd_valid),
      .st_rd_ctx   (st_rd_ctx),
      .st_rd_addr  (st_rd_addr),
      .st_rd_data  (st_rd_data),
      .zeroize     (zeroize),
      .zeroize_done(zeroize_done)
  );

  // Port signals gathered into arrays for the bench
  logic                  rd_req [NUM_PORTS];
  ctx_addr_t             rd_addr[NUM_PORTS];
  logic      [LANES-1:0] rd_mask[NUM_PORTS];
  logic                  wr_req [NUM_PORTS];
  ctx_addr_t             wr_addr[NUM_PORTS];
  logic      [LANES-1:0] wr_mask[NUM_PORTS];
  slice_t                wr_data[NUM_PORTS];
  logic                  rd_gnt [NUM_PORTS];
  logic                  wr_gnt [NUM_PORTS];
  slice_t                rd_data[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port[p].rd_req = rd_req[p];
    assign port[p].rd_addr = rd_addr[p];
    assign port[p].rd_mask = rd_mask[p];
    assign port[p].wr_req = wr_req[p];
    assign port[p].wr_addr = wr_addr[p];
    assign port[p].wr_mask = wr_mask[p];
    assign port[p].wr_data = wr_data[p];
    assign rd_gnt[p] = port[p].rd_gnt;
    assign wr_gnt[p] = port[p].wr_gnt;
    assign rd_data[p] = port[p].rd_data;
  end

  // REFERENCE MEMORY
  class RefMemory;
    word_t words[NUM_CTX][CTX_WORDS];
    bit known[NUM_CTX][CTX_WORDS];

    function void write(int ctx, int addr, word_t value);
      words[ctx][addr%CTX_WORDS] = value;
      known[ctx][addr%CTX_WORDS] = 1;
    endfunction

    function void clear(int ctx);
      for (int a = 0; a < CTX_WORDS; a++) write(ctx, a, '0);
    endfunction
  endclass

  // One read waiting for its data
  typedef struct {
    int ctx;
    int addr;
    logic [LANES-1:0] mask;
    int source;  // engine port index, or NUM_PORTS for staging
    longint unsigned due;
    slice_t expected;  // taken at the grant, before that cycle's writes
    logic [LANES-1:0] known;
  } pending_read_t;

  RefMemory mem = new();
  pending_read_t reads[$];
  longint unsigned cycle = 0;
  int grant_errors;
  int data_errors;
  int ownership_errors;
  int reads_checked;
  int grants_seen[NUM_PORTS];
  int refusals_seen[NUM_PORTS];
  string phase_failure;
  bit staging_any_ctx;

  function automatic logic [LANES-1:0] banks_of(input ctx_addr_t addr,
                                                input logic [LANES-1:0] mask);
    logic [LANES-1:0] banks = '0;
    for (int k = 0; k < LANES; k++) if (mask[k]) banks[(int'(addr)+k)%LANES] = 1'b1;
    return banks;
  endfunction

  function automatic pending_read_t snapshot(input int ctx, input ctx_addr_t addr,
                                             input logic [LANES-1:0] mask, input int source);
    pending_read_t r;
    r.ctx = ctx;
    r.addr = int'(addr);
    r.mask = mask;
    r.source = source;
    r.due = cycle + 2;
    for (int k = 0; k < LANES; k++) begin
      r.expected[k] = mem.words[ctx][(int'(addr)+k)%CTX_WORDS];
      r.known[k] = mem.known[ctx][(int'(addr)+k)%CTX_WORDS];
    end
    return r;
  endfunction

  task automatic idle_inputs();
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_req[p]  = 1'b0;
      wr_req[p]  = 1'b0;
      rd_addr[p] = '0;
      wr_addr[p] = '0;
      rd_mask[p] = '0;
      wr_mask[p] = '0;
      wr_data[p] = '0;
    end
    st_wr_valid = 1'b0;
    st_rd_valid = 1'b0;
    st_wr_ctx = !engine_ctx;
    st_rd_ctx = !engine_ctx;
    st_wr_addr = '0;
    st_rd_addr = '0;
    st_wr_mask = '0;
    st_wr_data = '0;
    zeroize = '0;
  endtask

  function automatic slice_t random_slice();
    slice_t value;
    for (int k = 0; k < LANES; k++) value[k] = {$urandom(), $urandom()};
    return value;
  endfunction

  // Check data due this cycle, then drive requests, then check grants and
  // update the reference. Inputs change at the falling edge.
  task automatic step(input int load, input bit staging, input bit hot_banks);
    logic [LANES-1:0] rd_taken;
    logic [LANES-1:0] wr_taken;
    @(negedge clk);
    cycle++;
    while (reads.size() > 0 && reads[0].due == cycle) begin
      pending_read_t r = reads.pop_front();
      slice_t got = (r.source == NUM_PORTS) ? st_rd_data : rd_data[r.source];
      for (int k = 0; k < LANES; k++) begin
        if (r.mask[k] && r.known[k]) begin
          reads_checked++;
          if (got[k] !== r.expected[k]) begin
            data_errors++;
            if (data_errors < 5)
              $display(
                  "data: source %0d ctx %0d word %0d: %h, expected %h",
                  r.source,
                  r.ctx,
                  (r.addr + k) % CTX_WORDS,
                  got[k],
                  r.expected[k]
              );
          end
        end
      end
    end

    idle_inputs();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int base = hot_banks ? ($urandom_range(
          0, 3
      ) * 8 + $urandom_range(
          0, 7
      )) : $urandom_range(
          0, CTX_WORDS - 1
      );
      rd_req[p] = ($urandom_range(0, 99) < load);
      rd_addr[p] = ctx_addr_t'(base);
      rd_mask[p] = 8'($urandom());
      wr_req[p] = ($urandom_range(0, 99) < load);
      wr_addr[p] =
          ctx_addr_t'(hot_banks ? base + $urandom_range(0, 7) : $urandom_range(0, CTX_WORDS - 1));
      wr_mask[p] = 8'($urandom());
      wr_data[p] = random_slice();
    end
    if (staging) begin
      if (staging_any_ctx) begin
        st_wr_ctx = 1'($urandom());
        st_rd_ctx = 1'($urandom());
      end
      st_wr_valid = ($urandom_range(0, 99) < 50);
      st_wr_addr  = ctx_addr_t'($urandom_range(0, CTX_WORDS - 1));
      st_wr_mask  = 8'($urandom());
      st_wr_data  = random_slice();
      st_rd_valid = ($urandom_range(0, 99) < 50);
      st_rd_addr  = ctx_addr_t'($urandom_range(0, CTX_WORDS - 1));
    end

    #1;
    rd_taken = '0;
    wr_taken = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [LANES-1:0] rd_banks = banks_of(rd_addr[p], rd_mask[p]);
      logic [LANES-1:0] wr_banks = banks_of(wr_addr[p], wr_mask[p]);
      logic expect_rd = rd_req[p] && ((rd_banks & rd_taken) == '0);
      logic expect_wr = wr_req[p] && ((wr_banks & wr_taken) == '0);
      if (rd_gnt[p] !== expect_rd || wr_gnt[p] !== expect_wr) begin
        grant_errors++;
        if (grant_errors < 5)
          $display(
              "grant: port %0d read %b/%b write %b/%b",
              p,
              rd_gnt[p],
              expect_rd,
              wr_gnt[p],
              expect_wr
          );
      end
      if (expect_rd) begin
        rd_taken |= rd_banks;
        grants_seen[p]++;
        reads.push_back(snapshot(engine_ctx, rd_addr[p], rd_mask[p], p));
      end else if (rd_req[p]) begin
        refusals_seen[p]++;
      end
      if (expect_wr) wr_taken |= wr_banks;
    end
    if (st_rd_valid) reads.push_back(snapshot(st_rd_ctx, st_rd_addr, '1, NUM_PORTS));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wr_req[p] && ((banks_of(wr_addr[p], wr_mask[p]) & ~wr_taken) == '0) && wr_gnt[p]) begin
        for (int k = 0; k < LANES; k++)
        if (wr_mask[p][k]) mem.write(engine_ctx, int'(wr_addr[p]) + k, wr_data[p][k]);
      end
    end
    if (st_wr_valid) begin
      for (int k = 0; k < LANES; k++)
      if (st_wr_mask[k]) mem.write(st_wr_ctx, int'(st_wr_addr) + k, st_wr_data[k]);
    end
  endtask

  task automatic drain_reads();
    repeat (3) step(0, 0, 0);
  endtask

  // Zeroize a context, counting cycles to the done pulse, with engine traffic beside it
  task automatic zeroize_context(input int ctx, output int cycles);
    @(negedge clk);
    idle_inputs();
    zeroize[ctx] = 1'b1;
    @(negedge clk);
    zeroize = '0;
    cycles  = 1;
    while (!zeroize_done[ctx] && cycles < 1000) begin
      step(60, 0, 0);
      cycles++;
    end
    mem.clear(ctx);
  endtask

  // WATCHDOG
  // A hang ends the run with a verdict instead of a wall-clock kill
  longint unsigned clock_count = 0;
  longint unsigned watchdog_cycles;

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > watchdog_cycles) begin
      $display("TEST opram_run FAIL watchdog after %0d cycles", watchdog_cycles);
      $finish;
    end
  end

  function automatic void verdict(input string name, input string reason);
    if (reason == "") $display("TEST %s PASS", name);
    else $display("TEST %s FAIL %s", name, reason);
  endfunction

  initial begin
    int seed;
    int cycles;
    int grant_before;
    int data_before;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 100000;
    idle_inputs();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Both contexts start from zeroize, so every word is known afterwards
    engine_ctx = 1'b0;
    zeroize_context(1, cycles);
    verdict("opram_zeroize_ctx1", (cycles > 130) ? $sformatf("took %0d cycles", cycles) : "");
    $display("MEASURE opram_zeroize_cycles %0d (target 128)", cycles);
    drain_reads();
    engine_ctx = 1'b1;
    zeroize_context(0, cycles);
    verdict("opram_zeroize_ctx0", (cycles > 130) ? $sformatf("took %0d cycles", cycles) : "");
    drain_reads();

    // Zeroed contents read back through staging and engine ports
    grant_before = grant_errors;
    data_before  = data_errors;
    repeat (300) step(40, 1, 0);
    drain_reads();
    verdict("opram_random_traffic", (grant_errors != grant_before) ? $sformatf(
            "%0d grant mismatches", grant_errors - grant_before
            ) : (data_errors != data_before) ? $sformatf(
            "%0d data mismatches", data_errors - data_before) : "");

    // Heavy contention on a few rows, every port busy every cycle
    grant_before = grant_errors;
    data_before  = data_errors;
    repeat (2000) step(100, 1, 1);
    drain_reads();
    verdict(
        "opram_contention", (grant_errors != grant_before) ? $sformatf(
        "%0d grant mismatches", grant_errors - grant_before
        ) : (data_errors != data_before) ? $sformatf(
        "%0d data mismatches", data_errors - data_before
        ) : (refusals_seen[2] == 0 || refusals_seen[1] == 0) ? "lower ports never refused" : "");

    // Ownership swaps between bursts, staging always on the other context
    grant_before = grant_errors;
    data_before  = data_errors;
    for (int burst = 0; burst < 20; burst++) begin
      repeat (100) step(70, 1, burst % 2);
      drain_reads();
      engine_ctx = !engine_ctx;
    end
    verdict("opram_context_swap", (grant_errors != grant_before) ? $sformatf(
            "%0d grant mismatches", grant_errors - grant_before
            ) : (data_errors != data_before) ? $sformatf(
            "%0d data mismatches", data_errors - data_before) : "");

    // Staging on both contexts while the engine ports are quiet, as when a
    // finished context is unloaded before the engine starts the other one
    grant_before = grant_errors;
    data_before = data_errors;
    staging_any_ctx = 1'b1;
    repeat (500) step(0, 1, 0);
    drain_reads();
    staging_any_ctx = 1'b0;
    verdict("opram_unload_engine_ctx", (data_errors != data_before) ? $sformatf(
            "%0d data mismatches", data_errors - data_before) : "");

    // A second zeroize clears what the traffic wrote
    zeroize_context(!engine_ctx, cycles);
    drain_reads();
    data_before = data_errors;
    repeat (200) step(0, 1, 0);
    drain_reads();
    verdict("opram_zeroize_after_traffic", (data_errors != data_before) ? $sformatf(
            "%0d words not zero", data_errors - data_before) : "");

    verdict("opram_reads_checked", (reads_checked < 10000) ? $sformatf(
            "only %0d words checked", reads_checked) : "");
    $display("opram bench: %0d cycles, %0d words checked, grants %0d/%0d/%0d, refusals %0d/%0d/%0d",
             clock_count, reads_checked, grants_seen[0], grants_seen[1], grants_seen[2],
             refusals_seen[0], refusals_seen[1], refusals_seen[2]);
    $finish;
  end

endmodule
