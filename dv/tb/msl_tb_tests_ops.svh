// OPCODE AND SIZE TESTS
// Jobs run from PF queue 0 unless stated, one at a time or in batches, and
// every opcode and size pair of the table is expected to run a program.

localparam int OPS_QUEUE = 0;
localparam int OPS_VF_QUEUE = 9;
localparam int OPS_LOAD_QUEUE = 1;
localparam int OPS_VF = 3;
localparam int OPS_TIMEOUT = 6_000_000;

// DigestInfo of SHA-256, RFC 8017 section 9.2, note 1
localparam bit [151:0] SHA256_DIGEST_INFO = 152'h3031300d060960864801650304020105000420;

string extra_sig_lines[$];

// Full P-384 and P-521 jobs are long, so test-top runs them at P-256 only and
// the long test "curves" at every curve. Refusals at staging run everywhere.
bit all_curves;

function bit full_run(int curve);
  return all_curves || curve == CURVE_P256;
endfunction

// The long test "curves" runs three tests on one reset, because a second
// start() would measure READY from the first release of reset.
bit ops_started;
bit ops_batching;
msl_tb_op_check ops_pending[$];

task ops_start();
  if (ops_started) return;
  ops_started = 1;
  if (!$test$plusargs("MAX_CYCLES")) max_cycles = 40_000_000;
  start();
  host.setup_queue(OPS_QUEUE, 0, 3, 1, 1, 8);
  host.setup_queue(OPS_LOAD_QUEUE, 0, 3);
  host.setup_queue(OPS_VF_QUEUE, OPS_VF, 3);
endtask

function num_t random_bits(int bits);
  num_t value = '0;
  for (int i = 0; i < bits; i += 64) value[i+:64] = rng.next();
  for (int i = bits; i < 4096; i++) value[i] = 1'b0;
  return value;
endfunction

// A limit below 2 leaves no value to draw. It comes from a key that was not
// read, and is reported instead of looping until the wall-clock guard.
function num_t random_below(num_t limit);
  num_t value;
  int   bits = num_bits(limit);
  if (limit < 2) begin
    msl_tb_report::error($sformatf("no value to draw below %0h", limit));
    return 0;
  end
  do value = random_bits(bits); while (value == 0 || value >= limit);
  return value;
endfunction

function int curve_bytes(int curve);
  return msl_tb_model::field_bytes(8'(curve));
endfunction

function string curve_name(int curve);
  case (curve)
    CURVE_P256: return "P-256";
    CURVE_P384: return "P-384";
    default: return "P-521";
  endcase
endfunction

// e already cut to the bit length of the order
function num_t random_digest(int curve);
  return random_bits(num_bits(ec_order(curve)));
endfunction

// ONE JOB
// The outcome is the status once decode passes. Result bytes are compared
// when the job is expected to succeed and the expectation is given, and a job
// that ends in any other status must not write its output buffer.
task run_op(output msl_tb_job job, input int q, input bit [7:0] opcode, input bit [7:0] size,
            input int slot, input byte_queue_t in_bytes, input bit [7:0] outcome,
            input byte_queue_t expected, input string what, input bit [63:0] owner = 64'h1,
            input string sig_prefix = "");
  bit is_load = (opcode == 8'h08);
  int f;
  bit key_in_slot = (slot >= 0) && !is_load;
  int out_bytes = msl_tb_model::out_len(opcode, size);
  bit [63:0] in_addr;
  bit [63:0] out_addr;
  bit [7:0] status;
  msl_tb_job jobs[$];
  msl_tb_op_check check = new();
  if (is_load && ops_batching) q = OPS_LOAD_QUEUE;
  f = sb.qs[q].func;
  in_addr = host.alloc(f, (in_bytes.size() > 0) ? in_bytes.size() : 16);
  out_addr = (out_bytes > 0) ? host.alloc(f, out_bytes) : 64'h0;
  job = new();
  job.desc = make_desc(
      opcode,
      size,
      key_in_slot,
      (slot >= 0) ? slot : 0,
      32'(rng.next()),
      in_addr,
      in_bytes.size(),
      out_addr,
      out_bytes
  );
  if (is_load) job.desc.owner_mask = owner;
  foreach (in_bytes[i]) mem.poke(in_addr + 64'(i), in_bytes[i]);
  if (out_bytes > 0) mem.fill(out_addr, out_bytes, 8'h5A);
  status = model.decode(job.desc, f);
  if (status == 8'h00) status = outcome;
  job.allowed.push_back(status);
  if (is_load && status == 8'h00) model.load_reserved(slot, owner);
  host.submit(q, job);
  check.job = job;
  check.expected = expected;
  check.what = what;
  check.out_bytes = out_bytes;
  check.sig_prefix = sig_prefix;
  if (ops_batching && !is_load) begin
    ops_pending.push_back(check);
    return;
  end
  jobs.push_back(job);
  host.wait_jobs(jobs, OPS_TIMEOUT, what);
  if (is_load && status == 8'h00) model.load_done_size(slot, size, job.done && job.status == 8'h00);
  check_op(check);
endtask

function void check_op(msl_tb_op_check check);
  msl_tb_job job = check.job;
  bit [7:0] status = job.allowed[0];
  string what = check.what;
  if (!job.done) return;
  msl_tb_report::info(
      $sformatf(
      "%s: %s in %0d cycles", what, status_name(job.status), job.cpl_cycle - job.fetch_cycle));
  if (job.status != 8'h00 && job.first_result_cycle >= 0)
    msl_tb_report::error(
        $sformatf("%s: ended %s but wrote its output buffer", what, status_name(job.status)));
  if (job.status == 8'h00 && status == 8'h00 && check.expected.size() > 0) begin
    int wrong = 0;
    int first = -1;
    if (check.expected.size() != check.out_bytes)
      msl_tb_report::error($sformatf(
                           "%s: %0d expected bytes for a %0d-byte result",
                           what,
                           check.expected.size(),
                           check.out_bytes
                           ));
    foreach (check.expected[i]) begin
      if (mem.peek(job.desc.out_addr + 64'(i)) != check.expected[i]) begin
        wrong++;
        if (first < 0) first = i;
      end
    end
    if (wrong > 0)
      msl_tb_report::error($sformatf(
                           "%s: %0d of %0d result bytes differ, first at byte %0d (%02h, expected %02h)",
                           what,
                           wrong,
                           check.expected.size(),
                           first,
                           mem.peek(
                               job.desc.out_addr + 64'(first)
                           ),
                           check.expected[first]
                           ));
  end
  if (check.sig_prefix != "" && job.status == 8'h00)
    extra_sig_lines.push_back({
                              check.sig_prefix,
                              $sformatf(
                                  " %0h",
                                  get_be(
                                      out_field(job, 0, check.out_bytes), 0, check.out_bytes
                                  )
                              )
                              });
endfunction

// BATCHES
// From ops_batch() to ops_wait() each job is submitted without waiting, and
// its checks run once the batch is done, so independent jobs run side by
// side on the engines. A KEY_LOAD goes to a queue of its own and waits for
// its completion, because later jobs of the batch may name its slot and the
// completions of one queue are written in ring order.

function void ops_batch();
  ops_batching = 1;
endfunction

task ops_wait();
  foreach (ops_pending[i]) begin
    msl_tb_job jobs[$];
    jobs.push_back(ops_pending[i].job);
    host.wait_jobs(jobs, OPS_TIMEOUT, ops_pending[i].what);
  end
  foreach (ops_pending[i]) check_op(ops_pending[i]);
  ops_pending.delete();
  ops_batching = 0;
endtask

function byte_queue_t out_field(msl_tb_job job, int offset, int length);
  byte_queue_t bytes;
  for (int i = 0; i < length; i++) bytes.push_back(mem.peek(job.desc.out_addr + 64'(offset + i)));
  return bytes;
endfunction

function void secret_num(num_t value, int bytes);
  for (int i = 0; i < bytes; i += 32) sb.add_secret(value[8*i+:256]);
endfunction

task load_ec_key(int curve, int slot, num_t d, bit [7:0] outcome, bit [63:0] owner = 64'h1);
  msl_tb_job   job;
  byte_queue_t in_bytes;
  byte_queue_t none;
  put_be(in_bytes, d, curve_bytes(curve));
  secret_num(d, curve_bytes(curve));
  run_op(job, OPS_QUEUE, 8'h08, 8'(curve), slot, in_bytes, outcome, none, $sformatf(
         "KEY_LOAD %s slot %0d", curve_name(curve), slot), owner);
endtask

task key_load_at(int slot, bit [7:0] size, byte_queue_t in_bytes, bit [7:0] outcome, string what,
                 bit [63:0] owner = 64'h1);
  msl_tb_job   job;
  byte_queue_t none;
  run_op(job, OPS_QUEUE, 8'h08, size, slot, in_bytes, outcome, none, what, owner);
  if (outcome == 8'h00) expect_slot(slot, {8'h00, msl_tb_model::key_type(size), 4'h1}, what);
  else expect_slot(slot, 16'h0000, what);
endtask

function msl_tb_rsa_key rsa_key(string name);
  msl_tb_rsa_key key = new();
  if (!key.read(name))
    msl_tb_report::error($sformatf("RSA key %s not found in %s", name, RSA_KEY_FILE));
  secret_num(key.p, key.field_bytes() / 2);
  secret_num(key.q, key.field_bytes() / 2);
  secret_num(key.dp, key.field_bytes() / 2);
  secret_num(key.dq, key.field_bytes() / 2);
  secret_num(key.qinv, key.field_bytes() / 2);
  return key;
endfunction

// EMSA-PKCS1-v1_5 encoding of a random SHA-256 digest, so Python can verify
// the signature with the library's own padding check
function num_t pkcs1_message(int length, output bit [255:0] digest);
  num_t m = '0;
  digest = rng.wide256();
  m[255:0] = digest;
  m[407:256] = SHA256_DIGEST_INFO;
  for (int i = 416; i < 8 * (length - 2); i++) m[i] = 1'b1;
  m[8*(length-2)+:8] = 8'h01;
  return m;
endfunction

// RSA_CRT_SIGN of m on a slot key, checked against the reference and logged for Python
task rsa_sign_job(msl_tb_rsa_key key, int q, int slot, num_t m, bit [7:0] outcome, string what,
                  bit [255:0] digest = '0, bit python = 0);
  msl_tb_job job;
  byte_queue_t in_bytes;
  byte_queue_t expected;
  int length = key.field_bytes();
  num_t s;
  string sig_prefix = "";
  put_be(in_bytes, m, length);
  if (python) sig_prefix = $sformatf("RSA %0h %0h %064h", key.n, key.e, digest);
  if (outcome == 8'h00) begin
    s = key.sign(m);
    if (ref_mod_exp(s, num_t'(key.e), key.n) != m)
      msl_tb_report::error($sformatf("%s: reference signature does not verify", what));
    put_be(expected, s, length);
  end
  // A conditional string argument of a task is freed twice by the simulator,
  // so the prefix is built in a variable first.
  run_op(job, q, 8'h06, key.size, slot, in_bytes, outcome, expected, what, 64'h1, sig_prefix);
endtask

task rsa_public_job(bit [7:0] size, num_t modulus, bit [31:0] e, num_t m, string what);
  msl_tb_job job;
  byte_queue_t in_bytes;
  byte_queue_t expected;
  int length = msl_tb_model::field_bytes(size);
  bit [7:0] outcome = msl_tb_model::rsa_public_status(size, modulus, e, m);
  put_be(in_bytes, modulus, length);
  put_be(in_bytes, num_t'(e), 4);
  put_be(in_bytes, m, length);
  if (outcome == 8'h00) put_be(expected, ref_mod_exp(m, num_t'(e), modulus), length);
  run_op(job, OPS_QUEUE, 8'h07, size, -1, in_bytes, outcome, expected, what);
endtask

function void write_extra_signatures(string name);
  int fd = $fopen($sformatf("%s/top_%s_signatures.txt", out_dir, name), "w");
  if (fd == 0) begin
    msl_tb_report::error("cannot write the signature file");
    return;
  end
  foreach (extra_sig_lines[i]) $fdisplay(fd, "%s", extra_sig_lines[i]);
  $fclose(fd);
  msl_tb_report::info($sformatf("%0d signatures written", extra_sig_lines.size()));
endfunction

// RSA PUBLIC
task t_rsa_public();
  msl_tb_rsa_key keys[$];
  ops_start();
  ops_batch();
  keys.push_back(rsa_key("rsa2048"));
  keys.push_back(rsa_key("rsa2047"));
  keys.push_back(rsa_key("rsa3071"));
  keys.push_back(rsa_key("rsa4095"));
  foreach (keys[k]) begin
    num_t  n = keys[k].n;
    string name = keys[k].name;
    rsa_public_job(keys[k].size, n, keys[k].e, random_below(n), {name, " public"});
    rsa_public_job(keys[k].size, n, 32'd3, n - 1, {name, " public e = 3, m = N - 1"});
  end

  // range checks at RSA-2048
  begin
    num_t n = keys[0].n;
    rsa_public_job(8'd4, n, 32'd65537, 0, "public m = 0");
    rsa_public_job(8'd4, n, 32'd65537, 1, "public m = 1");
    rsa_public_job(8'd4, n, 32'd65537, n, "public m = N");
    rsa_public_job(8'd4, n, 32'd65537, n + 1, "public m = N + 1");
    rsa_public_job(8'd4, n, 32'd65536, random_below(n), "public e even");
    rsa_public_job(8'd4, n, 32'd1, random_below(n), "public e = 1");
    rsa_public_job(8'd4, n, 32'd0, random_below(n), "public e = 0");
    rsa_public_job(8'd4, n, 32'hFFFF_FFFF, random_below(n), "public e all-ones");
  end
  ops_wait();
  drain();
endtask

// RSA CRT SIGN THROUGH KEY_LOAD
task t_rsa_sign();
  msl_tb_rsa_key key;
  bit [255:0] digest;
  num_t m;
  ops_start();
  ops_batch();
  key = rsa_key("rsa2048");
  key_load_at(2, 8'd4, key.load_bytes(), 8'h00, "KEY_LOAD RSA-2048", 64'h1 | (64'h1 << OPS_VF));
  for (int i = 0; i < 2; i++) begin
    m = pkcs1_message(256, digest);
    rsa_sign_job(key, (i == 0) ? OPS_QUEUE : OPS_VF_QUEUE, 2, m, 8'h00, $sformatf(
                 "RSA-2048 sign %0d", i), digest, 1);
  end
  rsa_sign_job(key, OPS_QUEUE, 2, 0, 8'h00, "RSA-2048 sign m = 0");
  rsa_sign_job(key, OPS_QUEUE, 2, key.n - 1, 8'h00, "RSA-2048 sign m = N - 1");
  rsa_sign_job(key, OPS_QUEUE, 2, key.n, 8'h07, "RSA-2048 sign m = N");
  rsa_sign_job(key, OPS_QUEUE, 2, num_t'({2048{1'b1}}), 8'h07, "RSA-2048 sign m all-ones");
  ops_wait();
  write_extra_signatures("rsa_sign");
  drain();
endtask

// The requirements' 2,047-bit modulus with p < q, loaded and used at RSA-2048
task t_rsa_pq();
  msl_tb_rsa_key key;
  bit [255:0] digest;
  ops_start();
  ops_batch();
  key = rsa_key("rsa2047");
  if (!(key.p < key.q) || num_bits(key.n) != 2047)
    msl_tb_report::error("key rsa2047 is not a 2,047-bit modulus with p < q");
  key_load_at(7, 8'd4, key.load_bytes(), 8'h00, "KEY_LOAD 2,047-bit key, p < q");
  rsa_sign_job(key, OPS_QUEUE, 7, pkcs1_message(256, digest), 8'h00, "2,047-bit sign", digest, 1);
  rsa_sign_job(key, OPS_QUEUE, 7, key.n - 1, 8'h00, "2,047-bit sign m = N - 1");
  rsa_sign_job(key, OPS_QUEUE, 7, key.n, 8'h07, "2,047-bit sign m = N");
  rsa_sign_job(key, OPS_QUEUE, 7, num_t'(1) << 2047, 8'h07, "2,047-bit sign m = 2^2047");
  ops_wait();
  write_extra_signatures("rsa_pq");
  drain();
endtask

// Moduli one bit short at 3,072 and 4,096 bits
task t_rsa_short();
  string names[2] = '{"rsa3071", "rsa4095"};
  ops_start();
  foreach (names[k]) begin
    msl_tb_rsa_key key = rsa_key(names[k]);
    bit [255:0] digest;
    int slot = 10 + k;
    if (num_bits(key.n) != 8 * key.field_bytes() - 1)
      msl_tb_report::error($sformatf("key %s is not one bit short", names[k]));
    key_load_at(slot, key.size, key.load_bytes(), 8'h00, {"KEY_LOAD ", names[k]});
    rsa_sign_job(key, OPS_QUEUE, slot, pkcs1_message(key.field_bytes(), digest), 8'h00, {
                 names[k], " sign"}, digest, 1);
    rsa_sign_job(key, OPS_QUEUE, slot, key.n, 8'h07, {names[k], " sign m = N"});
  end
  write_extra_signatures("rsa_short");
  drain();
endtask

// KEY_LOAD checks and the verify-after-sign fault
task t_rsa_fault();
  msl_tb_rsa_key key;
  msl_tb_rsa_key bad;
  ops_start();
  ops_batch();
  key   = rsa_key("rsa2048");

  // inconsistent keys are refused and leave the slot empty
  bad   = rsa_key("rsa2048");
  bad.n = bad.n + 2;
  key_load_at(4, 8'd4, bad.load_bytes(), 8'h07, "KEY_LOAD p*q != N");
  bad = rsa_key("rsa2048");
  bad.qinv = ref_mod(bad.qinv + 1, bad.p);
  key_load_at(4, 8'd4, bad.load_bytes(), 8'h07, "KEY_LOAD q_inv*q != 1 mod p");

  // a corrupted d_p passes the load checks, and the sign fails its fault check
  bad = rsa_key("rsa2048");
  bad.dp = bad.dp ^ (num_t'(1) << 100);
  key_load_at(4, 8'd4, bad.load_bytes(), 8'h00, "KEY_LOAD corrupted d_p");
  rsa_sign_job(bad, OPS_QUEUE, 4, random_below(key.n), 8'h0A, "sign with corrupted d_p");

  // the same key intact in another slot still signs
  key_load_at(5, 8'd4, key.load_bytes(), 8'h00, "KEY_LOAD intact key");
  rsa_sign_job(key, OPS_QUEUE, 5, random_below(key.n), 8'h00, "sign with the intact key");
  ops_wait();
  drain();
endtask

// KEY_ACCESS BETWEEN KEY TYPES
task t_key_access();
  msl_tb_rsa_key key;
  msl_tb_job job;
  byte_queue_t in_bytes;
  byte_queue_t none;
  num_t d = random_below(ec_order(CURVE_P256));
  ops_start();
  ops_batch();
  key = rsa_key("rsa2048");
  key_load_at(1, 8'd4, key.load_bytes(), 8'h00, "KEY_LOAD RSA-2048");
  load_ec_key(CURVE_P256, 2, d, 8'h00);
  load_ec_key(CURVE_P384, 3, random_below(ec_order(CURVE_P384)), 8'h00);

  // an RSA slot named by EC opcodes
  put_be(in_bytes, random_digest(CURVE_P256), 32);
  run_op(job, OPS_QUEUE, 8'h01, 8'd0, 1, in_bytes, 8'h05, none, "P-256 sign on an RSA slot");
  in_bytes.delete();
  run_op(job, OPS_QUEUE, 8'h03, 8'd0, 1, in_bytes, 8'h05, none, "P-256 keygen on an RSA slot");

  // EC slots named by RSA_CRT_SIGN, and RSA slots at the wrong size
  put_be(in_bytes, random_below(key.n), 256);
  run_op(job, OPS_QUEUE, 8'h06, 8'd4, 2, in_bytes, 8'h05, none, "RSA-2048 sign on a P-256 slot");
  run_op(job, OPS_QUEUE, 8'h06, 8'd4, 3, in_bytes, 8'h05, none, "RSA-2048 sign on a P-384 slot");
  in_bytes.delete();
  put_be(in_bytes, random_below(key.n), 384);
  run_op(job, OPS_QUEUE, 8'h06, 8'd5, 1, in_bytes, 8'h05, none,
         "RSA-3072 sign on an RSA-2048 slot");

  // EC slots at the wrong curve
  in_bytes.delete();
  put_be(in_bytes, random_digest(CURVE_P256), 32);
  run_op(job, OPS_QUEUE, 8'h01, 8'd0, 3, in_bytes, 8'h05, none, "P-256 sign on a P-384 slot");
  in_bytes.delete();
  put_be(in_bytes, random_digest(CURVE_P384), 48);
  run_op(job, OPS_QUEUE, 8'h01, 8'd1, 2, in_bytes, 8'h05, none, "P-384 sign on a P-256 slot");

  // RSA sign without KEY_IN_SLOT
  run_op(job, OPS_QUEUE, 8'h06, 8'd4, -1, in_bytes, 8'h05, none, "RSA-2048 sign without a slot");

  // an RSA slot not owned by the function
  in_bytes.delete();
  put_be(in_bytes, random_below(key.n), 256);
  run_op(job, OPS_VF_QUEUE, 8'h06, 8'd4, 1, in_bytes, 8'h05, none,
         "RSA-2048 sign from a VF not in the mask");

  // the slots still work with their own opcodes
  rsa_sign_job(key, OPS_QUEUE, 1, random_below(key.n), 8'h00, "RSA-2048 sign on its slot");
  begin
    num_t qx, qy;
    byte_queue_t expected;
    void'(ec_pubkey(CURVE_P256, d, qx, qy));
    put_be(expected, qx, 32);
    put_be(expected, qy, 32);
    in_bytes.delete();
    run_op(job, OPS_QUEUE, 8'h03, 8'd0, 2, in_bytes, 8'h00, expected, "P-256 keygen on its slot");
  end
  ops_wait();
  drain();
endtask

// ECDSA VERIFY
task verify_job(int curve, num_t e, num_t r, num_t s, num_t qx, num_t qy, bit [7:0] outcome,
                string what);
  msl_tb_job job;
  byte_queue_t in_bytes;
  byte_queue_t none;
  int length = curve_bytes(curve);
  put_be(in_bytes, e, length);
  put_be(in_bytes, r, length);
  put_be(in_bytes, s, length);
  put_be(in_bytes, qx, length);
  put_be(in_bytes, qy, length);
  run_op(job, OPS_QUEUE, 8'h02, 8'(curve), -1, in_bytes, outcome, none, {
         curve_name(curve), " verify ", what});
endtask

// Expected status of a verify with in-range inputs, from the reference
function bit [7:0] verify_outcome(int curve, num_t e, num_t r, num_t s, num_t qx, num_t qy);
  int valid = ec_verify(curve, qx, qy, e, r, s);
  if (valid < 0) return 8'h07;
  return (valid == 1) ? 8'h00 : 8'h0C;
endfunction

task t_ec_verify();
  ops_start();
  ops_batch();
  for (int curve = 0; curve < 3; curve++) begin
    num_t n = ec_order(curve);
    num_t p = ec_prime(curve);
    num_t d = random_below(n);
    num_t e = random_digest(curve);
    num_t k = random_below(n);
    num_t qx, qy, r, s, gx, gy;
    void'(ec_pubkey(curve, d, qx, qy));
    void'(ec_pubkey(curve, 1, gx, gy));
    void'(ec_sign(curve, d, e, k, r, s));
    if (!full_run(curve)) continue;
    verify_job(curve, e, r, s, qx, qy, 8'h00, "good");
    if (ec_verify(curve, qx, qy, e, r, s) != 1)
      msl_tb_report::error($sformatf("%s reference signature does not verify", curve_name(curve)));

    // r = x(R) + p - n with R = kG, so only an unconditional (r + n) compare accepts it
    begin
      num_t k_crafted, rx, ry, r_crafted, s_crafted;
      do begin
        k_crafted = random_below(n);
        void'(ec_pubkey(curve, k_crafted, rx, ry));
        r_crafted = rx + (p - n);
      end while (r_crafted >= n);
      s_crafted = ref_mod_mul(ref_mod_exp(k_crafted, n - 2, n),
                              ref_mod(e + ref_mod_mul(r_crafted, d, n), n), n);
      if (ref_mod(r_crafted + n, p) != rx)
        msl_tb_report::error($sformatf("%s crafted r: r + n is not x(R) mod p", curve_name(curve)));
      if (ec_verify(curve, qx, qy, e, r_crafted, s_crafted) != 0)
        msl_tb_report::error($sformatf(
                             "%s crafted r: the reference does not reject it", curve_name(curve)));
      verify_job(curve, e, r_crafted, s_crafted, qx, qy, 8'h0C, "crafted r = x(R) + p - n");
    end

    // x(R) in [n, p) with r = x(R) - n, accepted through the (r + n) compare
    begin
      num_t e_edge, r_edge, s_edge, qx_edge, qy_edge;
      if (verify_edge_row(curve, "x_above_n", e_edge, r_edge, s_edge, qx_edge, qy_edge)) begin
        if (ec_verify(curve, qx_edge, qy_edge, e_edge, r_edge, s_edge) != 1)
          msl_tb_report::error(
              $sformatf("%s x_above_n: the reference does not accept it", curve_name(curve)));
        verify_job(curve, e_edge, r_edge, s_edge, qx_edge, qy_edge, 8'h00, "x(R) above n");
      end
    end
    if (curve != CURVE_P256) continue;

    // rejected signatures
    verify_job(curve, e, r, (s == n - 1) ? 1 : s + 1, qx, qy, verify_outcome(
               curve, e, r, (s == n - 1) ? 1 : s + 1, qx, qy), "s + 1");
    verify_job(curve, e ^ 1, r, s, qx, qy, verify_outcome(curve, e ^ 1, r, s, qx, qy),
               "other digest");

    // u1*G + u2*Q at infinity: e = -r*d mod n makes u1 + u2*d = 0
    begin
      num_t e_inf = ref_mod_sub(0, ref_mod_mul(r, d, n), n);
      verify_job(curve, e_inf, r, s, qx, qy, 8'h0C, "u1*G + u2*Q at infinity");
    end

    // Q = -G, a good signature and the sum at infinity (e = r)
    begin
      num_t neg_gy = p - gy;
      num_t r2, s2;
      void'(ec_sign(curve, n - 1, e, k, r2, s2));
      verify_job(curve, e, r2, s2, gx, neg_gy, verify_outcome(curve, e, r2, s2, gx, neg_gy),
                 "Q = -G good");
      verify_job(curve, r2, r2, s2, gx, neg_gy, 8'h0C, "Q = -G, e = r at infinity");
    end

    // range checks
    verify_job(curve, e, 0, s, qx, qy, 8'h07, "r = 0");
    verify_job(curve, e, n, s, qx, qy, 8'h07, "r = n");
    verify_job(curve, e, r, 0, qx, qy, 8'h07, "s = 0");
    verify_job(curve, e, r, n, qx, qy, 8'h07, "s = n");
    verify_job(curve, e, r, s, qx, qy + 1, 8'h07, "Q off the curve");
  end
  begin
    num_t n = ec_order(CURVE_P521);
    num_t p = ec_prime(CURVE_P521);
    num_t d = random_below(n);
    num_t e = random_digest(CURVE_P521);
    num_t qx, qy, r, s;
    void'(ec_pubkey(CURVE_P521, d, qx, qy));
    void'(ec_sign(CURVE_P521, d, e, random_below(n), r, s));
    verify_job(CURVE_P521, e, r, s, qx + p, qy, 8'h07, "(Qx + p, Qy)");
    verify_job(CURVE_P521, e, r, s, qx, qy + p, 8'h07, "(Qx, Qy + p)");
  end
  ops_wait();
  drain();
endtask

// ECDH
task ecdh_job(int curve, int slot, num_t d, num_t px, num_t py, bit [7:0] outcome, string what);
  msl_tb_job job;
  byte_queue_t in_bytes;
  byte_queue_t expected;
  int length = curve_bytes(curve);
  num_t x, y;
  put_be(in_bytes, px, length);
  put_be(in_bytes, py, length);
  if (slot < 0) begin
    put_be(in_bytes, d, length);
    secret_num(d, length);
  end
  if (outcome == 8'h00) begin
    int status = ec_point_mul(curve, d, px, py, x, y);
    if (status == 1) outcome = 8'h0B;
    else if (status != 0) outcome = 8'h07;
    else put_be(expected, x, length);
  end
  run_op(job, OPS_QUEUE, 8'h04, 8'(curve), slot, in_bytes, outcome, expected, {
         curve_name(curve), " ECDH ", what});
endtask

task t_ecdh();
  ops_start();
  ops_batch();
  for (int curve = 0; curve < 3; curve++) begin
    num_t n = ec_order(curve);
    num_t p = ec_prime(curve);
    num_t d = random_below(n);
    num_t slot_d = random_below(n);
    num_t px, py;
    void'(ec_pubkey(curve, random_below(n), px, py));
    if (full_run(curve)) begin
      ecdh_job(curve, -1, d, px, py, 8'h00, "inline key");
      load_ec_key(curve, 8 + curve, slot_d, 8'h00);
      ecdh_job(curve, 8 + curve, slot_d, px, py, 8'h00, "slot key");
      ecdh_job(curve, -1, n - 1, px, py, 8'h00, "d = n - 1");
    end
    ecdh_job(curve, -1, 0, px, py, 8'h07, "inline d = 0");
    ecdh_job(curve, -1, n, px, py, 8'h07, "inline d = n");
    // The on-curve check runs the whole program, 530,000 cycles at P-521, so
    // CI takes it at P-256 only and the long run at every curve
    if (full_run(curve)) ecdh_job(curve, -1, d, px, py + 1, 8'h07, "P off the curve");
    if (curve == CURVE_P521) begin
      ecdh_job(curve, -1, d, px + p, py, 8'h07, "(x + p, y)");
      ecdh_job(curve, -1, d, px, py + p, 8'h07, "(x, y + p)");
    end
  end
  ops_wait();
  drain();
endtask

// EC_KEYGEN
task keygen_job(int curve, int slot, num_t d, bit [7:0] outcome, string what);
  msl_tb_job job;
  byte_queue_t in_bytes;
  byte_queue_t expected;
  int length = curve_bytes(curve);
  num_t qx, qy;
  if (slot < 0) begin
    put_be(in_bytes, d, length);
    secret_num(d, length);
  end
  if (outcome == 8'h00) begin
    void'(ec_pubkey(curve, d, qx, qy));
    put_be(expected, qx, length);
    put_be(expected, qy, length);
  end
  run_op(job, OPS_QUEUE, 8'h03, 8'(curve), slot, in_bytes, outcome, expected, {
         curve_name(curve), " keygen ", what});
endtask

task t_keygen();
  ops_start();
  ops_batch();
  for (int curve = 0; curve < 3; curve++) begin
    num_t n = ec_order(curve);
    num_t slot_d = random_below(n);
    if (full_run(curve)) begin
      keygen_job(curve, -1, random_below(n), 8'h00, "inline key");
      load_ec_key(curve, 12 + curve, slot_d, 8'h00);
      keygen_job(curve, 12 + curve, slot_d, 8'h00, "slot key");
      keygen_job(curve, -1, 1, 8'h00, "d = 1");
      keygen_job(curve, -1, n - 1, 8'h00, "d = n - 1");
    end
    keygen_job(curve, -1, 0, 8'h07, "inline d = 0");
    keygen_job(curve, -1, n, 8'h07, "inline d = n");
    load_ec_key(curve, 20 + curve, 0, 8'h07);
    load_ec_key(curve, 20 + curve, n, 8'h07);
    expect_slot(20 + curve, 16'h0000, "after refused EC loads");
  end
  ops_wait();
  drain();
endtask

// Verify, ECDH and keygen at every curve
task t_curves();
  all_curves = 1;
  t_ec_verify();
  t_ecdh();
  t_keygen();
endtask

// ECDSA SIGN AT P-384 AND P-521
// A sign takes h + 2 entropy words (h data words per value) and its nonce
// comes from the first h + 1, so with one job at a time the words of each
// sign are known. A refused job may or may not take words, so after one the
// next signature's words are searched for instead.
int nonce_next;
bit nonce_resync;

task sign_curve_job(int curve, int slot, num_t d, num_t e, string what);
  msl_tb_job job;
  byte_queue_t in_bytes;
  byte_queue_t none;
  int length = curve_bytes(curve);
  num_t qx, qy, r, s;
  put_be(in_bytes, e, length);
  if (slot < 0) begin
    put_be(in_bytes, d, length);
    secret_num(d, length);
  end
  run_op(job, OPS_QUEUE, 8'h01, 8'(curve), slot, in_bytes, 8'h00, none, {
         curve_name(curve), " sign ", what});
  if (!job.done || job.status != 8'h00) return;
  r = get_be(out_field(job, 0, length), 0, length);
  s = get_be(out_field(job, length, length), 0, length);
  void'(ec_pubkey(curve, d, qx, qy));
  if (ec_verify(curve, qx, qy, e, r, s) != 1)
    msl_tb_report::error($sformatf("%s sign %s: signature does not verify", curve_name(curve), what
                         ));
  // Python takes P-521 digests of SHA-512 length only
  if (curve != CURVE_P521 || num_bits(e) <= 512)
    extra_sig_lines.push_back($sformatf("%s %0h %0h %0h %0h %0h", curve_name(curve), qx, qy, e, r, s
                              ));
  begin
    int words = ec_seed_words(curve);
    int last = nonce_resync ? ent.consumed.size() - words : nonce_next;
    bit found = 0;
    for (int i = nonce_next; i <= last && i + words <= ent.consumed.size() && !found; i++) begin
      bit [63:0] seed[$];
      num_t k, r2, s2;
      for (int w = 0; w < words; w++) seed.push_back(ent.consumed[i+w]);
      void'(ec_nonce(curve, seed, k));
      if (ec_sign(curve, d, e, k, r2, s2) == 0 && r2 == r && s2 == s) begin
        found = 1;
        msl_tb_report::info($sformatf(
                            "%s sign %s: nonce from entropy words %0d..%0d",
                            curve_name(
                                curve
                            ),
                            what,
                            i,
                            i + words - 1
                            ));
        nonce_next = i + words + 1;
      end
    end
    if (!found)
      msl_tb_report::error($sformatf(
                           "%s sign %s: entropy words from %0d do not give the signature",
                           curve_name(
                               curve
                           ),
                           what,
                           nonce_next
                           ));
    nonce_resync = 0;
  end
endtask

task t_sign_curves();
  ops_start();
  nonce_next   = sb.entropy_base;
  nonce_resync = 0;
  for (int curve = 1; curve < 3; curve++) begin
    num_t n = ec_order(curve);
    num_t slot_d = random_below(n);
    sign_curve_job(curve, -1, random_below(n), random_digest(curve), "inline key");
    load_ec_key(curve, 16 + curve, slot_d, 8'h00);
    sign_curve_job(curve, 16 + curve, slot_d, random_digest(curve), "slot key");
    sign_curve_job(curve, -1, 1, random_digest(curve), "d = 1");
    sign_curve_job(curve, -1, n - 1, random_digest(curve), "d = n - 1");
    sign_curve_job(curve, -1, random_below(n), 0, "e = 0");
    begin
      msl_tb_job   job;
      byte_queue_t in_bytes;
      byte_queue_t none;
      put_be(in_bytes, random_digest(curve), curve_bytes(curve));
      put_be(in_bytes, n, curve_bytes(curve));
      run_op(job, OPS_QUEUE, 8'h01, 8'(curve), -1, in_bytes, 8'h07, none, {
             curve_name(curve), " sign inline d = n"});
      nonce_resync = 1;
    end
  end
  write_extra_signatures("sign_curves");
  drain();
endtask

// X25519
function byte_queue_t x25519_u(num_t value);
  byte_queue_t bytes;
  for (int i = 0; i < 32; i++) bytes.push_back(value[8*i+:8]);
  return bytes;
endfunction

task x25519_job(int slot, byte_queue_t k, byte_queue_t u, string what);
  msl_tb_job job;
  byte_queue_t in_bytes;
  byte_queue_t expected;
  bit [7:0] outcome = 8'h00;
  in_bytes = u;
  if (slot < 0) foreach (k[i]) in_bytes.push_back(k[i]);
  if (x25519(k, u, expected) != 0) begin
    outcome = 8'h0B;
    expected.delete();
  end
  run_op(job, OPS_QUEUE, 8'h05, 8'd3, slot, in_bytes, outcome, expected, {"X25519 ", what});
endtask

// Eight jobs fill two rounds of the four engines in CI. The long test
// x25519_all adds u = 2^255 - 1 and the low-order values p - 1 and p + 1.
bit x25519_all;

task t_x25519();
  num_t p = (num_t'(1) << 255) - 19;
  byte_queue_t k = x25519_u(random_bits(256));
  byte_queue_t slot_k = x25519_u(random_bits(256));
  byte_queue_t zero;
  byte_queue_t out;
  ops_start();
  ops_batch();
  sb.add_secret(get_be(k, 0, 32));
  sb.add_secret(get_be(slot_k, 0, 32));

  x25519_job(-1, k, x25519_u(9), "base point");
  x25519_job(-1, k, x25519_u(random_bits(255)), "random u");
  key_load_at(6, 8'd3, slot_k, 8'h00, "KEY_LOAD X25519");
  x25519_job(6, slot_k, x25519_u(9), "slot key");

  // non-canonical u: u + p and the top bit set
  x25519_job(-1, k, x25519_u(p + 9), "u = p + 9");
  x25519_job(-1, k, x25519_u((num_t'(1) << 255) | 9), "u = 9 with bit 255 set");
  if (x25519_all) x25519_job(-1, k, x25519_u((num_t'(1) << 255) - 1), "u = 2^255 - 1");

  // low-order u, each giving an all-zero output by the reference
  begin
    num_t low[$] = '{0, 1, p};
    if (x25519_all) low = '{0, 1, p - 1, p, p + 1};
    foreach (low[i]) begin
      if (x25519(k, x25519_u(low[i]), out) != 1)
        msl_tb_report::error($sformatf("reference X25519 of u = %0h is not all-zero", low[i]));
      x25519_job(-1, k, x25519_u(low[i]), $sformatf("low-order u = %0h", low[i]));
    end
  end
  ops_wait();
  drain();
endtask
