// P-256 sign bench at the engine ports
module msl_engine_sign_tb (
    input logic clk,
    output logic rst_n,
    msl_eng_if eng
);
  import msl_engine_sign_pkg::*;

  string case_path;
  string signature_path;
  string job_path;
  int seed;
  int random_jobs;

  msl_engine_sign_if tb (.clk(clk));

  assign rst_n = tb.rst_n;

  initial begin : main
    msl_engine_sign_test test;
    string bench;
    if (!$value$plusargs("bench=%s", bench) || bench != "sign") disable main;
    if (!$value$plusargs("cases=%s", case_path)) case_path = "dv/tests/cases/p256_sign_edges.txt";
    if (!$value$plusargs("signatures=%s", signature_path))
      signature_path = "build/engine_sign/p256_signatures.txt";
    if (!$value$plusargs("jobs=%s", job_path)) job_path = "build/engine_sign/p256_sign_jobs.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("random_jobs=%d", random_jobs)) random_jobs = 64;
    void'($urandom(seed));
    test = new(tb, eng);
    test.run(case_path, signature_path, job_path, random_jobs);
    $finish;
  end
endmodule
