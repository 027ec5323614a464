// Unit testbench of msl_entropy
`timescale 1ns / 1ps
module tb_entropy;
  import msl_pkg::*;

  localparam int DEPTH = 32;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        entropy_valid;
  logic        entropy_ready;
  logic [63:0] entropy_data;
  logic        tamper;

  always #5 clk = ~clk;

  // Cycle watchdog: the run ends far sooner, so reaching it means a hang
  localparam longint WATCHDOG_CYCLES = 1_000_000;
  longint watchdog_count = 0;
  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == WATCHDOG_CYCLES) begin
      $display("TEST entropy_watchdog FAIL no finish after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  msl_stream_if #(.DATA_BITS(64)) out ();

  msl_entropy dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .entropy_valid(entropy_valid),
      .entropy_ready(entropy_ready),
      .entropy_data (entropy_data),
      .out          (out),
      .tamper       (tamper)
  );

  // SOURCE AND SINK MODELS
  longint unsigned sent                            [$];
  longint unsigned next_word;
  int              errors;
  bit              taken;
  int              source_pct;
  int              sink_pct;
  longint unsigned state = 64'h1234_5678_9ABC_DEF1;

  function automatic int roll();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return int'(state % 100);
  endfunction

  function automatic void fail(string message);
    if (errors < 10) $display("ERROR %0t: %s", $time, message);
    errors++;
  endfunction

  // Drive at the falling edge and look at the settled handshake just after
  task automatic tick(int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      if (taken) entropy_valid = 1'b0;
      taken = 1'b0;
      if (!entropy_valid && roll() < source_pct) begin
        entropy_valid = 1'b1;
        entropy_data  = next_word;
      end
      out.ready = (roll() < sink_pct);
      #1;
      if (entropy_valid && entropy_ready) begin
        sent.push_back(entropy_data);
        next_word++;
        taken = 1'b1;
      end
      if (out.valid && out.ready) begin
        if (sent.size() == 0) fail($sformatf("word %h out of an empty buffer", out.data));
        else if (out.data != sent.pop_front()) fail($sformatf("word %h out of order", out.data));
      end
    end
  endtask

  function automatic void verdict(string name, bit ok, string reason);
    if (ok) $display("TEST %s PASS", name);
    else $display("TEST %s FAIL %s", name, reason);
  endfunction

  function automatic bit storage_clear();
    for (int slot = 0; slot < DEPTH; slot++) if (dut.words[slot] != '0) return 0;
    return 1;
  endfunction

  initial begin
    int peak = 0;
    errors = 0;
    next_word = 64'hA5A5_0000_0000_0001;
    entropy_valid = 1'b0;
    entropy_data = '0;
    out.ready = 1'b0;
    tamper = 1'b0;
    rst_n = 1'b0;
    source_pct = 0;
    sink_pct = 0;
    repeat (3) begin
      @(negedge clk);
      if (entropy_ready !== 1'b0) fail("entropy_ready high in reset");
      if (out.valid !== 1'b0) fail("out.valid high in reset");
    end
    rst_n = 1'b1;

    // Fill with the sink stopped, then drain
    source_pct = 100;
    tick(60);
    if (sent.size() != DEPTH)
      fail($sformatf("buffer holds %0d words, %0d expected", sent.size(), DEPTH));
    if (entropy_ready) fail("entropy_ready high with the buffer full");
    source_pct = 0;
    sink_pct   = 100;
    tick(60);
    if (sent.size() != 0) fail("buffer did not drain");
    if (!storage_clear()) fail("words left in storage after they were taken");
    verdict("entropy_fill_drain", errors == 0, "order, capacity or clearing");

    // Random traffic
    begin
      int errors_at_start = errors;
      source_pct = 60;
      sink_pct   = 50;
      tick(5000);
      source_pct = 0;
      sink_pct   = 100;
      tick(60);
      if (sent.size() != 0) fail("words lost in random traffic");
      verdict("entropy_random", errors == errors_at_start, "order or loss");
    end

    // Tamper, registered, empties and clears the buffer a cycle later, and it fills again while tamper stays high
    begin
      int errors_at_start = errors;
      source_pct = 100;
      sink_pct   = 0;
      tick(40);
      @(negedge clk);
      tamper = 1'b1;
      @(negedge clk);
      #1;
      if (out.valid) fail("out.valid high in the cycle after tamper");
      if (entropy_valid && entropy_ready) fail("word taken in the cycle after tamper");
      @(negedge clk);
      #1;
      if (!storage_clear()) fail("storage not cleared by tamper");
      if (out.valid) fail("old words left after tamper");
      sent.delete();
      entropy_valid = 1'b0;
      taken = 1'b0;
      tick(10);
      sink_pct   = 100;
      source_pct = 0;
      tick(40);
      if (sent.size() != 0) fail("buffer not usable while tamper is high");
      tamper = 1'b0;
      verdict("entropy_tamper", errors == errors_at_start, "flush or clearing");
    end

    // Reset falls just after a clock edge with room in the buffer and a word offered. A ready
    // in that cycle would take the word into a buffer that the reset then empties.
    begin
      int errors_at_start = errors;
      source_pct = 100;
      sink_pct   = 0;
      tick(40);
      source_pct = 0;
      sink_pct   = 100;
      tick(6);
      sink_pct = 0;
      tick(2);
      if (sent.size() == 0 || sent.size() >= DEPTH) fail("buffer not partly full before the reset");
      @(posedge clk);
      #1;
      rst_n = 1'b0;
      entropy_valid = 1'b1;
      entropy_data = next_word;
      #1;
      if (entropy_ready) fail("entropy_ready high in the first cycle of rst_n low");
      @(negedge clk);
      #1;
      if (entropy_ready) fail("entropy_ready high in the first cycle of rst_n low");
      @(negedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      sent.delete();
      entropy_valid = 1'b0;
      taken = 1'b0;
      source_pct = 60;
      sink_pct = 50;
      tick(200);
      source_pct = 0;
      sink_pct = 100;
      tick(60);
      if (sent.size() != 0) fail("words lost after the reset");
      verdict("entropy_reset_held", errors == errors_at_start, "ready in reset or loss after it");
    end
    $finish;
  end

endmodule
