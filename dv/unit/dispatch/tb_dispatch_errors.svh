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

  // RSA_PUBLIC MODULUS SHAPE
  // N must be odd with its top word at the job's size not zero. Every job
  // makes the same reads at the same times and reaches its range decision in
  // the same cycle, and a refused one ends there as a refusal of m >= N does.
  typedef struct {
    longint to_check;
    longint to_fin;
  } stage_trace_t;

  rd_req_t pass_reads[$];

  task automatic traced_public(input job_t tag, input logic [7:0] size, input big_t n,
                               input big_t m, input status_e want, input string what,
                               output stage_trace_t trace);
    rd_log.delete();
    public_job(tag, size, n, 32'h10001, m, want, what);
    trace.to_check = stage_check_cycle - stage_take_cycle;
    trace.to_fin = stage_fin_cycle - stage_take_cycle;
  endtask

  // Against the passing reference, whose reads are in pass_reads
  task automatic expect_trace(input stage_trace_t got, input stage_trace_t pass,
                              input stage_trace_t refuse, input status_e want, input string what);
    longint to_fin;
    to_fin = (want == STS_SUCCESS) ? pass.to_fin : refuse.to_fin;
    check(got.to_check == pass.to_check, $sformatf(
          "%s: range decision %0d cycles after the take, %0d for a passing job", what, got.to_check,
          pass.to_check));
    check(got.to_fin == to_fin, $sformatf("%s: staging took %0d cycles, expected %0d", what,
                                          got.to_fin, to_fin));
    check(rd_log.size() == pass_reads.size(), $sformatf(
          "%s: %0d read requests, %0d for a passing job", what, rd_log.size(), pass_reads.size()));
    foreach (rd_log[i]) begin
      if (i < pass_reads.size())
        check(rd_log[i].addr == pass_reads[i].addr && rd_log[i].bytes == pass_reads[i].bytes
              && rd_log[i].id == pass_reads[i].id && rd_log[i].at == pass_reads[i].at,
              $sformatf("%s: read request %0d differs from a passing job's", what, i));
    end
  endtask

  // m below n with the low bytes the model engine reads as a passing status
  function automatic big_t below(input big_t n);
    /*verilator no_inline_task*/
    big_t m;
    if (n <= big_t'(16'h0100)) return '0;
    m = n >> 1;
    m[15:0] = 16'h0100;
    return m;
  endfunction

  typedef struct {
    big_t n;
    status_e want;
    string what;
  } modulus_vector_t;

  task automatic case_public_modulus();
    logic [7:0] sizes[3] = '{8'h04, 8'h05, 8'h06};
    int tag;
    begin_case();
    reset_all();
    @(negedge clk);
    steady = 1'b1;
    tag = 0;
    /*verilator unroll_disable*/
    for (int z = 0; z < 3; z++) begin
      logic [7:0] size;
      int bits;
      big_t full;
      stage_trace_t pass;
      stage_trace_t refuse;
      modulus_vector_t vectors[$];
      vectors.delete();
      size = sizes[z];
      bits = 8 * field_len(size);
      full = modulus_of(size, 8'(13 * z + 7));

      // Reference jobs: a pass and a refusal of m = N
      traced_public(job_t'(tag++ % 16), size, full, below(full), STS_SUCCESS,
                    $sformatf("size %0d full N", z), pass);
      pass_reads = rd_log;
      traced_public(job_t'(tag++ % 16), size, full, full, STS_INVALID_INPUT,
                    $sformatf("size %0d m = N", z), refuse);
      expect_trace(refuse, pass, refuse, STS_INVALID_INPUT, $sformatf("size %0d m = N", z));
      $display("MEASURE dispatch_public_staging_cycles size %0d: decision %0d, pass %0d, refusal %0d",
               z, pass.to_check, pass.to_fin, refuse.to_fin);

      // Top word zero
      vectors.push_back(modulus_vector_t'{(big_t'(1) << (bits - 65)) + 1, STS_INVALID_INPUT, "N = 2^(8l-65) + 1"});
      vectors.push_back(modulus_vector_t'{(big_t'(1) << (bits - 64)) - 1, STS_INVALID_INPUT, "N = 2^(8l-64) - 1"});
      vectors.push_back(modulus_vector_t'{(big_t'(1) << (bits / 2)) + 1, STS_INVALID_INPUT, "N = 2^(4l) + 1"});
      vectors.push_back(modulus_vector_t'{big_t'(64'hFFFF_FFFF_FFFF_FFC5), STS_INVALID_INPUT, "64-bit N"});
      vectors.push_back(modulus_vector_t'{big_t'(1), STS_INVALID_INPUT, "N = 1"});
      if (size == 8'h04) begin
        vectors.push_back(modulus_vector_t'{(big_t'(1) << 1982) + 1, STS_INVALID_INPUT, "N = 2^1982 + 1"});
        vectors.push_back(modulus_vector_t'{(big_t'(1) << 1024) + 1, STS_INVALID_INPUT, "N = 2^1024 + 1"});
      end

      // Even
      vectors.push_back(modulus_vector_t'{(big_t'(1) << (bits - 1)) + 2, STS_INVALID_INPUT, "N = 2^(8l-1) + 2"});
      vectors.push_back(modulus_vector_t'{(big_t'(1) << bits) - 2, STS_INVALID_INPUT, "N = 2^(8l) - 2"});
      vectors.push_back(modulus_vector_t'{full - 1, STS_INVALID_INPUT, "full N - 1"});

      // Odd with the top word not zero
      vectors.push_back(modulus_vector_t'{(big_t'(1) << (bits - 64)) + 1, STS_SUCCESS, "N = 2^(8l-64) + 1"});
      vectors.push_back(modulus_vector_t'{(big_t'(1) << (bits - 1)) + 1, STS_SUCCESS, "N = 2^(8l-1) + 1"});
      vectors.push_back(modulus_vector_t'{(big_t'(1) << bits) - 1, STS_SUCCESS, "N = 2^(8l) - 1"});

      foreach (vectors[i]) begin
        stage_trace_t trace;
        string what;
        what = $sformatf("size %0d %s", z, vectors[i].what);
        traced_public(job_t'(tag++ % 16), size, vectors[i].n, below(vectors[i].n), vectors[i].want,
                      what, trace);
        expect_trace(trace, pass, refuse, vectors[i].want, what);
      end
    end
    @(negedge clk);
    steady = 1'b0;
    end_case("dispatch_public_modulus");
  endtask
