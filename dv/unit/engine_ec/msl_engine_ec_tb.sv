// NIST-curve verify, key generation and ECDH bench at the engine ports
module msl_engine_ec_tb (
    input logic clk,
    output logic rst_n,
    msl_eng_if eng
);
  import msl_engine_ec_pkg::*;

  string sizes;
  string edge_sizes;
  string case_dir;
  int random_jobs;
  int seed;

  msl_engine_ec_if tb (.clk(clk));

  assign rst_n = tb.rst_n;
  assign tb.fault_flipped = u_fault_probe.flipped;
  assign tb.fault_located = u_fault_probe.located;

  // The program's own end, before the padding to its fixed length
  logic fetch_enable_q = 1'b0;

  always @(posedge clk) begin
    fetch_enable_q <= dut.u_seq.fetch_enable;
    if (fetch_enable_q && !dut.u_seq.fetch_enable) tb.work_end <= tb.cycle;
  end

  initial begin : main
    msl_engine_ec_test test;
    string bench;
    if (!$value$plusargs("bench=%s", bench) || bench != "ec") disable main;
    if (!$value$plusargs("sizes=%s", sizes)) sizes = "p256,p384,p521";
    if (!$value$plusargs("edge_sizes=%s", edge_sizes)) edge_sizes = sizes;
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "dv/tests/cases";
    if (!$value$plusargs("random_jobs=%d", random_jobs)) random_jobs = 2;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    test = new(tb, eng);
    test.run(sizes, edge_sizes, case_dir, random_jobs);
    $finish;
  end
endmodule
