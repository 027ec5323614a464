  // RESULT-WRITE ERRORS ANSWERED EARLY
  // The response of a field can come back while a later field, or the last
  // words of the same one, are still being unloaded. Every answer time from
  // the cycle after the last word up to past the unload is tried.
  task automatic error_write_job(input job_t tag, input logic [7:0] op, input logic [63:0] in_addr,
                                 input logic [63:0] out_addr, input logic [63:0] error_addr,
                                 input int latency, input status_e want, input string what);
    desc_t d;
    status_e st;
    int engine;
    wr_latency = latency;
    wr_err_lo = error_addr;
    wr_err_hi = error_addr;
    d = job_desc(op, 8'h00, 1'b0, '0, in_addr, out_addr);
    run_job(tag, 1, d, st, engine);
    expect_status(st, want, $sformatf("%s, answered %0d cycles after its last word", what, latency + 1));
    wr_err_lo = '1;
    wr_err_hi = '0;
    wr_latency = 10;
  endtask

  localparam logic [63:0] SIGN_IN = OPERAND_BASE;
  localparam logic [63:0] KEYGEN_IN = OPERAND_BASE + 64;
  localparam logic [63:0] DH_IN = OPERAND_BASE + 96;
  localparam logic [63:0] PAGE_END = RESULT_BASE + 64'h1000;
  localparam logic [63:0] NO_ERROR = '1;

  task automatic case_write_error_early();
    big_t dh_x;
    int tag;
    begin_case();
    reset_all();
    put_field(SIGN_IN, E_VALUE);
    put_field(SIGN_IN + 32, D_VALUE);
    put_field(KEYGEN_IN, D_VALUE);
    dh_x = P256_P - 2;
    dh_x[15:0] = 16'h0100;
    put_value(DH_IN, dh_x, 32);
    put_value(DH_IN + 32, P256_P - 3, 32);
    put_field(DH_IN + 64, D_VALUE);
    tag = 0;

    /*verilator unroll_disable*/
    for (int latency = 0; latency <= 12; latency++) begin
      // Two fields, the first one refused
      error_write_job(job_t'(tag++ % 16), OP_SIGN, SIGN_IN, RESULT_BASE, RESULT_BASE, latency,
                      STS_DMA_ERROR, "sign, error on r");
      error_write_job(job_t'(tag++ % 16), OP_KEYGEN, KEYGEN_IN, RESULT_BASE, RESULT_BASE, latency,
                      STS_DMA_ERROR, "keygen, error on Qx");
      error_write_job(job_t'(tag++ % 16), OP_KEYGEN, KEYGEN_IN, RESULT_BASE, RESULT_BASE + 32,
                      latency, STS_DMA_ERROR, "keygen, error on Qy");

      // One field split at a 4 KiB boundary, either burst refused
      error_write_job(job_t'(tag++ % 16), OP_DH, DH_IN, PAGE_END - 16, PAGE_END - 16, latency,
                      STS_DMA_ERROR, "ECDH across 4 KiB, error on the first burst");
      error_write_job(job_t'(tag++ % 16), OP_DH, DH_IN, PAGE_END - 16, PAGE_END, latency,
                      STS_DMA_ERROR, "ECDH across 4 KiB, error on the second burst");

      // The same jobs answered OKAY
      error_write_job(job_t'(tag++ % 16), OP_KEYGEN, KEYGEN_IN, RESULT_BASE, NO_ERROR, latency,
                      STS_SUCCESS, "keygen, no error");
      error_write_job(job_t'(tag++ % 16), OP_DH, DH_IN, PAGE_END - 16, NO_ERROR, latency, STS_SUCCESS,
                      "ECDH across 4 KiB, no error");
    end
    check(get_value(PAGE_END - 16, 32) == dh_x, "ECDH result across 4 KiB");
    end_case("dispatch_write_error_early");
  endtask
