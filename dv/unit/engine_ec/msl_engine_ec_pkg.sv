// Jobs and checks of the NIST-curve verify, key generation and ECDH testbench at the engine ports
package msl_engine_ec_pkg;
  import msl_pkg::*;
  import msl_ucode_pkg::*;
  import msl_ossl_pkg::*;

  localparam int MAX_WORDS = 9;  // P-521 data words, the guard word sits above them
  localparam int ST_RD_LATENCY = 2;
  localparam int RESET_CYCLES = 16;
  localparam int ZEROIZE_TIMEOUT = 1_000;
  localparam longint unsigned VERIFY_CYCLE_BUDGET = 120_000;  // P-256, dispatch to done
  localparam longint unsigned JOB_TIMEOUT = 2_000_000;
  localparam longint unsigned MASK64 = 64'hffff_ffff_ffff_ffff;
  localparam string SHORT_VERIFY_EDGES = "q_off_curve";

  typedef logic [64*MAX_WORDS-1:0] value_t;
  typedef logic [2*64*MAX_WORDS-1:0] wide_t;
  typedef logic [63:0] words_q[$];
  typedef byte unsigned p384_bytes_t[48];
  typedef byte unsigned p521_bytes_t[66];

  // CURVES
  function automatic int curve_code(input size_e size);
    return int'(size);
  endfunction

  function automatic int field_words(input size_e size);
    case (size)
      SZ_P384: return 6;
      SZ_P521: return 9;
      default: return 4;
    endcase
  endfunction

  function automatic string size_name(input size_e size);
    case (size)
      SZ_P384: return "p384";
      SZ_P521: return "p521";
      default: return "p256";
    endcase
  endfunction

  // OPENSSL CALLS AT ANY NIST SIZE
  // The DPI functions take fixed-size byte arrays, so each size has its own conversion.
  function automatic void to_p384(input value_t value, output p384_bytes_t bytes);
    for (int i = 0; i < 48; i++) bytes[i] = value[8*(47-i)+:8];
  endfunction

  function automatic value_t from_p384(input p384_bytes_t bytes);
    value_t value = '0;
    for (int i = 0; i < 48; i++) value[8*(47-i)+:8] = bytes[i];
    return value;
  endfunction

  function automatic void to_p521(input value_t value, output p521_bytes_t bytes);
    for (int i = 0; i < 66; i++) bytes[i] = value[8*(65-i)+:8];
  endfunction

  function automatic value_t from_p521(input p521_bytes_t bytes);
    value_t value = '0;
    for (int i = 0; i < 66; i++) value[8*(65-i)+:8] = bytes[i];
    return value;
  endfunction

  function automatic int ec_order(input size_e size, output value_t n);
    p256_t n256;
    p384_bytes_t n384;
    p521_bytes_t n521;
    int status;
    case (size)
      SZ_P384: begin
        status = msl_ec_order(curve_code(size), n384);
        n = from_p384(n384);
      end
      SZ_P521: begin
        status = msl_ec_order(curve_code(size), n521);
        n = from_p521(n521);
      end
      default: begin
        status = p256_order(n256);
        n = value_t'(n256);
      end
    endcase
    return status;
  endfunction

  function automatic int ec_pubkey(input size_e size, input value_t d, output value_t qx,
                                   output value_t qy);
    p256_t x256, y256;
    p384_bytes_t d384, x384, y384;
    p521_bytes_t d521, x521, y521;
    int status;
    case (size)
      SZ_P384: begin
        to_p384(d, d384);
        status = msl_ec_pubkey(curve_code(size), d384, x384, y384);
        qx = from_p384(x384);
        qy = from_p384(y384);
      end
      SZ_P521: begin
        to_p521(d, d521);
        status = msl_ec_pubkey(curve_code(size), d521, x521, y521);
        qx = from_p521(x521);
        qy = from_p521(y521);
      end
      default: begin
        status = p256_pubkey(p256_t'(d), x256, y256);
        qx = value_t'(x256);
        qy = value_t'(y256);
      end
    endcase
    return status;
  endfunction

  function automatic int ec_sign(input size_e size, input value_t d, input value_t e,
                                 input value_t k, output value_t r, output value_t s);
    p256_t r256, s256;
    p384_bytes_t d384, e384, k384, r384, s384;
    p521_bytes_t d521, e521, k521, r521, s521;
    int status;
    case (size)
      SZ_P384: begin
        to_p384(d, d384);
        to_p384(e, e384);
        to_p384(k, k384);
        status = msl_ec_sign(curve_code(size), d384, e384, k384, r384, s384);
        r = from_p384(r384);
        s = from_p384(s384);
      end
      SZ_P521: begin
        to_p521(d, d521);
        to_p521(e, e521);
        to_p521(k, k521);
        status = msl_ec_sign(curve_code(size), d521, e521, k521, r521, s521);
        r = from_p521(r521);
        s = from_p521(s521);
      end
      default: begin
        status = p256_sign(p256_t'(d), p256_t'(e), p256_t'(k), r256, s256);
        r = value_t'(r256);
        s = value_t'(s256);
      end
    endcase
    return status;
  endfunction

  function automatic int ec_verify(input size_e size, input value_t qx, input value_t qy,
                                   input value_t e, input value_t r, input value_t s);
    p384_bytes_t x384, y384, e384, r384, s384;
    p521_bytes_t x521, y521, e521, r521, s521;
    case (size)
      SZ_P384: begin
        to_p384(qx, x384);
        to_p384(qy, y384);
        to_p384(e, e384);
        to_p384(r, r384);
        to_p384(s, s384);
        return msl_ec_verify(curve_code(size), x384, y384, e384, r384, s384);
      end
      SZ_P521: begin
        to_p521(qx, x521);
        to_p521(qy, y521);
        to_p521(e, e521);
        to_p521(r, r521);
        to_p521(s, s521);
        return msl_ec_verify(curve_code(size), x521, y521, e521, r521, s521);
      end
      default: begin
        return p256_verify(p256_t'(qx), p256_t'(qy), p256_t'(e), p256_t'(r), p256_t'(s));
      end
    endcase
  endfunction

  // k = seed mod (n - 1) + 1 from the seed words w0..wh
  function automatic int ec_nonce(input size_e size, input longint unsigned seed[11],
                                  output value_t k);
    longint unsigned seed384[7];
    longint unsigned seed521[10];
    p256_seed_t seed256;
    p256_t k256;
    p384_bytes_t k384;
    p521_bytes_t k521;
    int status;
    if (size == SZ_P256) begin
      foreach (seed256[i]) seed256[i] = seed[i];
      status = p256_nonce(seed256, k256);
      k = value_t'(k256);
    end else if (size == SZ_P384) begin
      foreach (seed384[i]) seed384[i] = seed[i];
      status = msl_ec_nonce(curve_code(size), seed384, k384);
      k = from_p384(k384);
    end else begin
      foreach (seed521[i]) seed521[i] = seed[i];
      status = msl_ec_nonce(curve_code(size), seed521, k521);
      k = from_p521(k521);
    end
    return status;
  endfunction

  // One job: inputs by field index of the EC staging map, the expected status and result
  class msl_engine_ec_job;
    string name;
    string group;
    opcode_e op;
    size_e size;
    value_t fields[5];
    int num_fields;
    value_t d;
    longint unsigned blind;
    longint unsigned entropy[11];  // sign: seed words, then the blinding word
    int num_entropy;
    int num_results;
    value_t expected_out[2];
    value_t out[2];
    logic [63:0] out_guard;
    eng_status_e expected;
    eng_status_e status;
    longint unsigned cycles;
    longint unsigned work;  // start to the program's own end
    bit fault;  // one bit flipped ahead of the program's fault check
    bit flipped;
    bit located;

    function new(input string name, input string group, input opcode_e op, input size_e size);
      this.name = name;
      this.group = group;
      this.op = op;
      this.size = size;
      num_fields = 0;
      num_entropy = 0;
      num_results = 0;
      out_guard = '0;
      fault = 0;
    endfunction
  endclass

  // Verdicts by group, in the TEST line format of the other benches
  class msl_engine_ec_scoreboard;
    int checks[string];
    int errors[string];
    string first[string];
    string order[$];

    function void expect_true(input string group, input bit ok, input string text);
      if (!checks.exists(group)) begin
        checks[group] = 0;
        errors[group] = 0;
        order.push_back(group);
      end
      checks[group]++;
      if (ok) return;
      if (errors[group] == 0) first[group] = text;
      errors[group]++;
      if (errors[group] <= 8) $display("ERROR %s: %s", group, text);
    endfunction

    function void report();
      foreach (order[i]) begin
        string group = order[i];
        if (errors[group] == 0) $display("TEST %s PASS", group);
        else
          $display(
              "TEST %s FAIL %0d of %0d checks, first: %s",
              group,
              errors[group],
              checks[group],
              first[group]
          );
      end
    endfunction
  endclass

  class msl_engine_ec_test;
    virtual msl_engine_ec_if tb;
    virtual msl_eng_if eng;
    msl_engine_ec_scoreboard scoreboard;
    msl_engine_ec_job jobs[$];
    size_e size;
    string prefix;
    value_t order;
    bit short_edges;  // this size runs the short edge set
    longint unsigned cycles_by_op[int][$];
    longint unsigned work_by_op[int][$];

    function new(input virtual msl_engine_ec_if tb, input virtual msl_eng_if eng);
      this.tb = tb;
      this.eng = eng;
      scoreboard = new();
    endfunction

    // RANDOM VALUES
    function value_t random_value();
      value_t value = '0;
      for (int w = 0; w < 2 * field_words(size); w++) value[32*w+:32] = $urandom();
      if (size == SZ_P521) value = value & ((value_t'(1) << 521) - 1);
      return value;
    endfunction

    function value_t random_scalar();
      return value_t'(random_value() % (order - 1)) + 1;
    endfunction

    function value_t mul_mod_n(input value_t a, input value_t b);
      return value_t'((wide_t'(a) * wide_t'(b)) % wide_t'(order));
    endfunction

    // VERIFY JOBS
    // The expected status comes from OpenSSL: 1 accepts, 0 rejects, and an error is a
    // public key off the curve.
    function void add_verify(input string name, input string group, input value_t e,
                             input value_t r, input value_t s, input value_t qx,
                             input value_t qy);
      msl_engine_ec_job job = new(name, group, OP_ECDSA_VERIFY, size);
      job.fields = '{e, r, s, qx, qy};
      job.num_fields = 5;
      case (ec_verify(size, qx, qy, e, r, s))
        1: job.expected = ENG_OK;
        0: job.expected = ENG_SIG_INVALID;
        default: job.expected = ENG_INVALID_INPUT;
      endcase
      jobs.push_back(job);
    endfunction

    // e is taken below n, as the specification's truncated hash
    function string random_verify(input int count);
      value_t d, e, k, r, s, qx, qy;
      for (int i = 0; i < count; i++) begin
        d = random_scalar();
        e = random_scalar();
        k = random_scalar();
        if (ec_pubkey(size, d, qx, qy) != 0) return "public key failed in the reference";
        if (ec_sign(size, d, e, k, r, s) != 0) return "sign failed in the reference";
        add_verify($sformatf("valid_%0d", i), {prefix, "_verify_random"}, e, r, s, qx, qy);
        add_verify($sformatf("bad_s_%0d", i), {prefix, "_verify_random"}, e, r, s ^ 4, qx, qy);
      end
      return "";
    endfunction

    // Lines of name, e, r, s, Qx, Qy and the status of the affine model. Both the model and
    // OpenSSL must agree on each line.
    function string read_verify_cases(input string path);
      int fd;
      string line;
      string name;
      string model;
      value_t v[5];
      fd = $fopen(path, "r");
      if (fd == 0) return {"cannot open ", path};
      while ($fgets(
          line, fd
      ) > 0) begin
        if (line.len() < 2 || line[0] == "#") continue;
        if ($sscanf(line, "%s %h %h %h %h %h %s", name, v[0], v[1], v[2], v[3], v[4], model) != 7)
        begin
          $fclose(fd);
          return {"unparsed line: ", line};
        end
        if (short_edges && !is_named(SHORT_VERIFY_EDGES, name)) continue;
        add_verify(name, {prefix, "_verify_edges"}, v[0], v[1], v[2], v[3], v[4]);
        scoreboard.expect_true({prefix, "_verify_reference"}, model == status_name(
                               jobs[$].expected), $sformatf(
                               "%s: OpenSSL gives %s, the affine model %s",
                               name,
                               status_name(jobs[$].expected),
                               model
                               ));
      end
      $fclose(fd);
      return "";
    endfunction

    static function string status_name(input eng_status_e status);
      case (status)
        ENG_OK: return "OK";
        ENG_SIG_INVALID: return "SIG_INVALID";
        ENG_INVALID_INPUT: return "INVALID_INPUT";
        ENG_ZERO_RESULT: return "ZERO_RESULT";
        ENG_FAULT: return "FAULT";
        default: return "ABORTED";
      endcase
    endfunction

    // KEY GENERATION AND ECDH JOBS
    function string add_keygen(input string name, input string group, input value_t d,
                               input longint unsigned blind);
      msl_engine_ec_job job = new(name, group, OP_EC_KEYGEN, size);
      job.d = d;
      job.blind = blind;
      job.num_results = 2;
      if (ec_pubkey(size, d, job.expected_out[0], job.expected_out[1]) != 0)
        return "public key failed in the reference";
      job.expected = ENG_OK;
      jobs.push_back(job);
      return "";
    endfunction

    // P is d2 G, or (x, y) off the curve when on_curve is clear; the shared x is that of
    // (d d2 mod n) G, which OpenSSL gives as a public key.
    function string add_ecdh(input string name, input string group, input value_t d,
                             input longint unsigned blind, input value_t d2, input bit on_curve);
      msl_engine_ec_job job = new(name, group, OP_ECDH, size);
      value_t px, py, shared_y;
      job.d = d;
      job.blind = blind;
      job.num_results = 1;
      if (ec_pubkey(size, d2, px, py) != 0) return "public key failed in the reference";
      if (!on_curve) py ^= 1;
      job.fields = '{px, py, '0, '0, '0};
      job.num_fields = 2;
      if (!on_curve) begin
        job.expected = ENG_INVALID_INPUT;
        job.expected_out[0] = '0;
      end else if (mul_mod_n(d, d2) == 0) begin
        job.expected = ENG_ZERO_RESULT;
        job.expected_out[0] = '0;
      end else begin
        job.expected = ENG_OK;
        if (ec_pubkey(size, mul_mod_n(d, d2), job.expected_out[0], shared_y) != 0)
          return "public key failed in the reference";
      end
      jobs.push_back(job);
      return "";
    endfunction

    // Edge scalars, extreme Hamming weights and blinding words of zero and all-ones, for
    // both secret programs, then count random keys each
    function string key_jobs(input int count);
      string reason;
      value_t d[8];
      longint unsigned blind[8];
      string names[8];
      int top = 0;  // top bit of n
      for (int b = 0; b < 64 * MAX_WORDS; b++) if (order[b]) top = b;
      names = '{
          "d_1",
          "d_n_minus_1",
          "d_n_minus_2",
          "d_2",
          "d_top_bit",
          "d_high_weight",
          "d_alternating",
          "blind_ones"
      };
      d = '{
          1,
          order - 1,
          order - 2,
          2,
          value_t'(1) << top,
          (value_t'(1) << top) - 1,
          {(64 * MAX_WORDS / 2) {2'b01}} % order,
          random_scalar()
      };
      blind = '{$urandom(), MASK64, 0, MASK64, 0, {$urandom(), $urandom()}, 0, MASK64};
      foreach (d[i]) begin
        if (short_edges) break;
        reason = add_keygen({"keygen_", names[i]}, {prefix, "_keygen_edges"}, d[i], blind[i]);
        if (reason == "")
          reason = add_ecdh(
              {"ecdh_", names[i]}, {prefix, "_ecdh_edges"}, d[i], blind[i], random_scalar(), 1
          );
        if (reason != "") return reason;
      end
      if (reason == "" && !short_edges)
        reason = add_ecdh("ecdh_p_is_g", {prefix, "_ecdh_edges"}, random_scalar(), 0, 1, 1);
      if (reason == "" && !short_edges)
        reason = add_ecdh(
            "ecdh_p_is_minus_g", {prefix, "_ecdh_edges"}, random_scalar(), MASK64, order - 1, 1
        );
      if (reason == "")
        reason = add_ecdh(
            "ecdh_p_off_curve", {prefix, "_ecdh_edges"}, random_scalar(), 0, random_scalar(), 0
        );
      // d = 0 passes no staging check, the program must still end at infinity
      if (reason == "" && !short_edges)
        reason = add_ecdh("ecdh_infinity", {prefix, "_ecdh_edges"}, 0, MASK64, random_scalar(), 1);
      if (size != SZ_P256) begin
        msl_engine_ec_job job = new("key_load", {prefix, "_key_load"}, OP_KEY_LOAD, size);
        job.expected = ENG_OK;
        jobs.push_back(job);
      end
      for (int i = 0; i < count && reason == ""; i++) begin
        reason = add_keygen($sformatf("keygen_random_%0d", i), {prefix, "_keygen_random"},
                            random_scalar(), {$urandom(), $urandom()});
        if (reason == "")
          reason = add_ecdh(
              $sformatf("ecdh_random_%0d", i),
              {prefix, "_ecdh_random"},
              random_scalar(),
              {$urandom(), $urandom()},
              random_scalar(),
              1
          );
      end
      return reason;
    endfunction

    // SIGN JOBS, P-384 AND P-521
    // The seed words w0..wh give the nonce, w(h+1) blinds. OpenSSL signs with the nonce
    // that its own reduction of the seed gives.
    function string add_sign(input string name, input string group, input value_t e,
                             input value_t d, input longint unsigned entropy[11]);
      msl_engine_ec_job job = new(name, group, OP_ECDSA_SIGN, size);
      value_t k;
      int status;
      job.fields = '{e, '0, '0, '0, '0};
      job.num_fields = 1;
      job.d = d;
      job.entropy = entropy;
      job.num_entropy = field_words(size) + 2;
      job.num_results = 2;
      if (ec_nonce(size, entropy, k) != 0) return "nonce failed in the reference";
      status = ec_sign(size, d, e, k, job.expected_out[0], job.expected_out[1]);
      case (status)
        0: job.expected = ENG_OK;
        1: begin
          job.expected = ENG_ZERO_RESULT;
          job.expected_out = '{'0, '0};
        end
        default: return "sign failed in the reference";
      endcase
      jobs.push_back(job);
      return "";
    endfunction

    // Seed words that give the nonce k back, k - 1 + m (n - 1) with m of up to 60 bits
    function void seed_for(input value_t k, output longint unsigned entropy[11]);
      wide_t seed = wide_t'(k - 1) + wide_t'({$urandom(), $urandom()} >> 4) * wide_t'(order - 1);
      entropy = '{default: 0};
      for (int i = 0; i <= field_words(size); i++) entropy[i] = seed[64*i+:64];
    endfunction

    function string sign_jobs(input int count);
      string reason = "";
      longint unsigned entropy[11];
      value_t k[3];
      string names[3];
      int h = field_words(size);
      k = '{1, order - 1, order - 2};
      names = '{"k_1", "k_n_minus_1", "k_n_minus_2"};
      foreach (k[i]) begin
        if (short_edges) break;
        for (int ones = 0; ones < 2 && reason == ""; ones++) begin
          seed_for(k[i], entropy);
          entropy[h+1] = ones ? MASK64 : 0;
          reason = add_sign($sformatf("sign_%s_blind_%0d", names[i], ones),
                            {prefix, "_sign_edges"}, random_scalar(), random_scalar(), entropy);
        end
      end
      entropy = '{default: MASK64};
      if (reason == "" && !short_edges)
        reason = add_sign("sign_seed_ones", {prefix, "_sign_edges"}, order - 1, order - 1,
                          entropy);
      entropy = '{default: 0};
      if (reason == "" && !short_edges)
        reason = add_sign("sign_d_1", {prefix, "_sign_edges"}, 0, 1, entropy);
      // e = -r d mod n makes s zero
      if (reason == "") begin
        value_t d = random_scalar();
        value_t k1;
        value_t r;
        value_t s;
        foreach (entropy[w]) entropy[w] = {$urandom(), $urandom()};
        if (ec_nonce(size, entropy, k1) != 0 || ec_sign(size, d, 0, k1, r, s) != 0)
          reason = "zero_s setup failed in the reference";
        else
          reason = add_sign("sign_zero_s", {prefix, "_sign_zero_result"},
                            (order - mul_mod_n(r, d)) % order, d, entropy);
      end
      for (int i = 0; i < count && reason == ""; i++) begin
        foreach (entropy[w]) entropy[w] = {$urandom(), $urandom()};
        reason = add_sign($sformatf("sign_random_%0d", i), {prefix, "_sign_random"},
                          random_scalar(), random_scalar(), entropy);
      end
      return reason;
    endfunction

    // FAULT JOBS
    // A clean job of each program runs first, so the probe knows where the program
    // checks its point. The faulted job must end FAULT at the program's own length
    // with every result word left zero.
    function string add_fault(input msl_engine_ec_job job);
      msl_engine_ec_job faulted = new({job.name, "_flipped"}, {prefix, "_fault"}, job.op, size);
      faulted.fields = job.fields;
      faulted.num_fields = job.num_fields;
      faulted.d = job.d;
      faulted.blind = job.blind;
      faulted.entropy = job.entropy;
      faulted.num_entropy = job.num_entropy;
      faulted.num_results = job.num_results;
      faulted.expected = ENG_FAULT;
      faulted.expected_out = '{'0, '0};
      faulted.fault = 1;
      jobs.push_back(faulted);
      return "";
    endfunction

    // A random job of the program already queued serves as the clean job
    function msl_engine_ec_job random_job(input opcode_e op);
      string group = {prefix, "_", op_name(op), "_random"};
      foreach (jobs[j]) begin
        if (jobs[j].op == op && jobs[j].size == size && jobs[j].group == group) return jobs[j];
      end
      return null;
    endfunction

    static function string op_name(input opcode_e op);
      case (op)
        OP_ECDSA_SIGN: return "sign";
        OP_ECDH: return "ecdh";
        default: return "keygen";
      endcase
    endfunction

    function string fault_jobs();
      string reason = "";
      longint unsigned entropy[11];
      msl_engine_ec_job clean;
      foreach (entropy[w]) entropy[w] = {$urandom(), $urandom()};
      if (size == SZ_P256) begin
        reason = add_sign("sign_clean", {prefix, "_sign_random"}, random_scalar(), random_scalar(),
                          entropy);
        if (reason == "") reason = add_fault(jobs[$]);
        clean = random_job(OP_ECDH);
        if (reason == "" && clean == null) begin
          reason = add_ecdh("ecdh_clean", {prefix, "_ecdh_random"}, random_scalar(), {$urandom(), $urandom()},
                            random_scalar(), 1);
          clean = jobs[$];
        end
        if (reason == "") reason = add_fault(clean);
      end
      clean = random_job(OP_EC_KEYGEN);
      if (reason == "" && clean == null) begin
        reason = add_keygen("keygen_clean", {prefix, "_keygen_random"}, random_scalar(),
                            {$urandom(), $urandom()});
        clean = jobs[$];
      end
      if (reason == "") reason = add_fault(clean);
      return reason;
    endfunction

    // ENGINE PORT
    task reset();
      tb.rst_n = 1'b0;
      eng.ctx_ready = '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        eng.ctx_op[c]   = OP_ECDSA_VERIFY;
        eng.ctx_size[c] = SZ_P256;
      end
      eng.abort = 1'b0;
      eng.st_wr_valid = 1'b0;
      eng.st_wr_ctx = 1'b0;
      eng.st_wr_addr = '0;
      eng.st_wr_mask = '0;
      eng.st_wr_data = '0;
      eng.st_rd_valid = 1'b0;
      eng.st_rd_ctx = 1'b0;
      eng.st_rd_addr = '0;
      eng.zeroize = '0;
      repeat (RESET_CYCLES) @(negedge tb.clk);
      tb.rst_n = 1'b1;
      @(negedge tb.clk);
    endtask

    task write_words(input ctx_addr_t addr, input words_q words);
      int next = 0;
      while (next < words.size()) begin
        eng.st_wr_valid = 1'b1;
        eng.st_wr_ctx   = 1'b0;
        eng.st_wr_addr  = addr + ctx_addr_t'(next);
        eng.st_wr_mask  = '0;
        eng.st_wr_data  = '0;
        for (int lane = 0; lane < CTX_BANKS && next + lane < words.size(); lane++) begin
          eng.st_wr_mask[lane] = 1'b1;
          eng.st_wr_data[lane] = words[next+lane];
        end
        next += CTX_BANKS;
        @(negedge tb.clk);
      end
      eng.st_wr_valid = 1'b0;
      eng.st_wr_mask  = '0;
    endtask

    task read_words(input ctx_addr_t addr, input int count, output words_q words);
      int rows = (count + CTX_BANKS - 1) / CTX_BANKS;
      words.delete();
      for (int step = 0; step < rows + ST_RD_LATENCY; step++) begin
        if (step >= ST_RD_LATENCY) begin
          for (int lane = 0; lane < CTX_BANKS; lane++) begin
            if (words.size() < count) words.push_back(eng.st_rd_data[lane]);
          end
        end
        eng.st_rd_valid = step < rows;
        eng.st_rd_ctx   = 1'b0;
        eng.st_rd_addr  = addr + ctx_addr_t'(CTX_BANKS * step);
        @(negedge tb.clk);
      end
      eng.st_rd_valid = 1'b0;
    endtask

    task zeroize(output bit ok);
      longint unsigned start = tb.cycle;
      eng.zeroize[0] = 1'b1;
      @(negedge tb.clk);
      eng.zeroize[0] = 1'b0;
      ok = 0;
      while (tb.cycle - start <= longint'(ZEROIZE_TIMEOUT)) begin
        if (eng.zeroize_done[0]) begin
          ok = 1;
          break;
        end
        @(negedge tb.clk);
      end
    endtask

    function words_q value_words(input value_t value, input size_e value_size);
      words_q words;
      for (int w = 0; w < field_words(value_size); w++) words.push_back(value[64*w+:64]);
      words.push_back(64'h0);
      return words;
    endfunction

    // Zeroize context 0, stage, start and wait for done; cycles are start to done
    task run_job(input msl_engine_ec_job job, output bit finished);
      bit ok;
      longint unsigned start_cycle;
      words_q words;
      int words_per_value = field_words(job.size);
      finished = 0;
      zeroize(ok);
      if (!ok) return;
      for (int k = 0; k < job.num_fields; k++) begin
        write_words(EC_IN_BASE + ctx_addr_t'(EC_FIELD_STRIDE * k),
                    value_words(job.fields[k], job.size));
      end
      if (job.op inside {OP_EC_KEYGEN, OP_ECDH, OP_ECDSA_SIGN}) begin
        write_words(EC_KEY_BASE, value_words(job.d, job.size));
        words.delete();
        if (job.op == OP_ECDSA_SIGN) begin
          for (int w = 0; w < job.num_entropy; w++) words.push_back(job.entropy[w]);
        end else begin
          words.push_back(job.blind);
        end
        write_words(EC_ENT_BASE, words);
      end
      eng.ctx_op[0] = job.op;
      eng.ctx_size[0] = job.size;
      tb.fault_arm = job.fault;
      eng.ctx_ready[0] = 1'b1;
      start_cycle = tb.cycle;
      while (!eng.start && tb.cycle - start_cycle < JOB_TIMEOUT) @(negedge tb.clk);
      eng.ctx_ready[0] = 1'b0;
      start_cycle = tb.cycle;
      while (!eng.done && tb.cycle - start_cycle < JOB_TIMEOUT) @(negedge tb.clk);
      if (!eng.done) return;
      job.status = eng.done_status;
      job.flipped = tb.fault_flipped;
      job.located = tb.fault_located;
      tb.fault_arm = 1'b0;
      job.cycles = tb.cycle - start_cycle;
      job.work = tb.work_end - start_cycle;
      finished = 1;
      @(negedge tb.clk);
      for (int k = 0; k < job.num_results; k++) begin
        read_words(EC_OUT_BASE + ctx_addr_t'(EC_FIELD_STRIDE * k), words_per_value + 1, words);
        job.out[k] = '0;
        for (int w = 0; w < words_per_value; w++) job.out[k][64*w+:64] = words[w];
        job.out_guard |= words[words_per_value];
      end
    endtask

    // Jobs of every size named, then run one at a time on context 0
    // Sizes not named in edge_sizes take the short edge set: the verify and ECDH refusals
    // of a point off the curve and the zero-s sign, beside the random keys and fault jobs.
    task run(input string sizes, input string edge_sizes, input string case_dir,
             input int random_jobs);
      string reason = "";
      bit finished;
      size_e all_sizes[3] = '{SZ_P256, SZ_P384, SZ_P521};
      foreach (all_sizes[i]) begin
        size   = all_sizes[i];
        prefix = size_name(size);
        if (!is_named(sizes, prefix)) continue;
        short_edges = !is_named(edge_sizes, prefix);
        if (ec_order(size, order) != 0) reason = "reference library gives no group order";
        if (reason == "") reason = random_verify(random_jobs);
        if (reason == "")
          reason = read_verify_cases({case_dir, "/", prefix, "_verify_edges.txt"});
        if (reason == "") reason = key_jobs(random_jobs);
        if (reason == "" && size != SZ_P256) reason = sign_jobs(random_jobs);
        if (reason == "" && size != SZ_P521) reason = fault_jobs();
        if (reason != "") break;
      end
      if (reason != "") begin
        scoreboard.expect_true("ec_control", 0, {"bench setup: ", reason});
        scoreboard.report();
        return;
      end
      reset();
      foreach (jobs[j]) begin
        run_job(jobs[j], finished);
        if (!finished) begin
          scoreboard.expect_true("ec_control", 0, $sformatf(
                                 "%s: no done within %0d cycles", jobs[j].name, JOB_TIMEOUT));
          break;
        end
        check_job(jobs[j]);
      end
      check_timing();
      scoreboard.report();
    endtask

    function bit is_named(input string list, input string name);
      for (int i = 0; i + name.len() <= list.len(); i++) begin
        if (list.substr(i, i + name.len() - 1) == name) return 1;
      end
      return 0;
    endfunction

    function void check_job(input msl_engine_ec_job job);
      scoreboard.expect_true(job.group, job.status == job.expected, $sformatf(
                             "%s: status %s, expected %s",
                             job.name,
                             status_name(job.status),
                             status_name(job.expected)
                             ));
      for (int k = 0; k < job.num_results; k++) begin
        scoreboard.expect_true(job.group, job.out[k] == job.expected_out[k], $sformatf(
                               "%s: result %0d is %h, expected %h",
                               job.name,
                               k,
                               job.out[k],
                               job.expected_out[k]
                               ));
      end
      scoreboard.expect_true(job.group, job.out_guard == 0, $sformatf(
                             "%s: a result guard word is not zero", job.name));
      if (job.fault)
        scoreboard.expect_true(job.group, job.flipped, $sformatf(
                               "%s: no bit flipped, %s", job.name, job.located ?
                               "the check's SYNC was not reached" :
                               "no clean job of the program located its check"));
      cycles_by_op[program_key(job.op, job.size)].push_back(job.cycles);
      work_by_op[program_key(job.op, job.size)].push_back(job.work);
    endfunction

    // Every job of a program takes the program's fixed length from start to done
    static function longint unsigned program_length(input opcode_e op, input size_e size);
      foreach (UCODE_PROGRAMS[i]) begin
        if (UCODE_PROGRAMS[i].op == op && UCODE_PROGRAMS[i].size == size)
          return longint'(UCODE_PROGRAMS[i].length);
      end
      return 0;
    endfunction

    static function int program_key(input opcode_e op, input size_e size);
      return 256 * int'(op) + int'(size);
    endfunction

    function void check_timing();
      opcode_e ops[5] = '{OP_ECDSA_SIGN, OP_ECDSA_VERIFY, OP_EC_KEYGEN, OP_ECDH, OP_KEY_LOAD};
      string names[5] = '{"sign", "verify", "keygen", "ecdh", "key_load"};
      size_e all_sizes[3] = '{SZ_P256, SZ_P384, SZ_P521};
      longint unsigned low;
      longint unsigned high;
      longint unsigned length;
      foreach (all_sizes[s]) begin
        foreach (ops[i]) begin
          string name = {size_name(all_sizes[s]), "_", names[i]};
          int key = program_key(ops[i], all_sizes[s]);
          if (!cycles_by_op.exists(key)) continue;
          low = cycles_by_op[key].min()[0];
          high = cycles_by_op[key].max()[0];
          length = program_length(ops[i], all_sizes[s]);
          $display("FIGURE %s_cycles %0d", name, high);
          $display("FIGURE %s_spread %0d", name, high - low);
          $display("FIGURE %s_jobs %0d", name, cycles_by_op[key].size());
          $display("FIGURE %s_work_end_max %0d", name, work_by_op[key].max()[0]);
          scoreboard.expect_true({name, "_cycles"}, high == low, $sformatf(
                                 "jobs took %0d to %0d cycles", low, high));
          scoreboard.expect_true({name, "_cycles"}, high == length, $sformatf(
                                 "jobs took %0d cycles, the program length is %0d", high, length));
          if (ops[i] == OP_ECDSA_VERIFY && all_sizes[s] == SZ_P256)
            scoreboard.expect_true({name, "_cycles"}, high <= VERIFY_CYCLE_BUDGET, $sformatf(
                                   "verify took %0d cycles, the budget is %0d",
                                   high,
                                   VERIFY_CYCLE_BUDGET
                                   ));
        end
      end
    endfunction
  endclass
endpackage
