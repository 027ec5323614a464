// Top of the NIST-curve verify, key generation and ECDH testbench at the engine ports
module msl_engine_ec_tb;
  import msl_engine_ec_pkg::*;

  localparam int WORD_BITS = 64;
  localparam int LANES = 8;

  logic clk;
  string sizes;
  string case_dir;
  int random_jobs;
  int seed;

  msl_engine_ec_if tb (.clk(clk));

  msl_eng_if #(.WORD_BITS(WORD_BITS)) eng ();

  msl_engine #(
      .WORD_BITS(WORD_BITS),
      .LANES(LANES)
  ) dut (
      .clk  (clk),
      .rst_n(tb.rst_n),
      .eng  (eng)
  );

  // The program's own end, before the padding to its fixed length
  logic fetch_enable_q = 1'b0;

  always @(posedge clk) begin
    fetch_enable_q <= dut.u_seq.fetch_enable;
    if (fetch_enable_q && !dut.u_seq.fetch_enable) tb.work_end <= tb.cycle;
  end

  // 400 MHz
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  initial begin
    msl_engine_ec_test test;
    if (!$value$plusargs("sizes=%s", sizes)) sizes = "p256,p384,p521";
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "dv/tests/cases";
    if (!$value$plusargs("random_jobs=%d", random_jobs)) random_jobs = 2;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    test = new(tb, eng);
    test.run(sizes, case_dir, random_jobs);
    $finish;
  end
endmodule
