// CONSTANT TIME OF THE OTHER OPERATIONS
// Each test sweeps one opcode and size the way t_ctime sweeps P-256 sign. Jobs
// run one at a time from fixed buffers on a quiet block with fixed memory
// latency, and every job's entropy words are queued before reset, so each
// result is compared exactly and any difference in timing or requests comes
// from the secret values. test-top takes the short edge set with CT_KEYS
// random keys, and CT_SLOW_KEYS of them for jobs past 200,000 cycles (P-384,
// P-521, RSA CRT sign). +CT_EDGES adds n - 2 and the extreme Hamming weights.

localparam int CT_QUEUE = 0;

bit ct_all_edges;
int ct_random_keys;
int ct_edge_count;

function void ct_options(bit slow);
  ct_random_keys = 64;
  void'($value$plusargs("CT_KEYS=%d", ct_random_keys));
  if (slow) void'($value$plusargs("CT_SLOW_KEYS=%d", ct_random_keys));
  ct_all_edges = $test$plusargs("CT_EDGES");
endfunction

// Blinding words cycle through zero, all-ones and a random value
function bit [63:0] ct_blind(int index);
  case (index % 3)
    0: return 64'h0;
    1: return '1;
    default: return rng.next();
  endcase
endfunction

// Secret scalars in [1, n): the edge values first, then random ones
function void ct_scalars(num_t n, ref num_t values[$]);
  int   bits = num_bits(n);
  num_t alternating = '0;
  for (int i = 0; i < bits - 1; i += 2) alternating[i] = 1'b1;
  values.push_back(1);
  values.push_back(n - 1);
  if (ct_all_edges) begin
    values.push_back(n - 2);
    values.push_back(num_t'(1) << (bits - 2));
    values.push_back((num_t'(1) << (bits - 1)) - 1);
    values.push_back(alternating);
  end
  ct_edge_count = values.size();
  for (int i = 0; i < ct_random_keys; i++) values.push_back(random_below(n));
endfunction

// X25519 u-coordinate from the RFC's little-endian hex string
function byte_queue_t ct_le_bytes(bit [255:0] text);
  byte_queue_t bytes;
  for (int i = 0; i < 32; i++) bytes.push_back(text[255-8*i-:8]);
  return bytes;
endfunction

// CASES
// Sign pairs every key with the nonce of the scalar list read backwards, so
// the edge keys get random nonces and the edge nonces random keys.
function void ct_sign_cases(int curve, ref msl_tb_ct_case cases[$]);
  num_t n = ec_order(curve);
  int length = curve_bytes(curve);
  int seed_words = ec_seed_words(curve);
  num_t scalars[$];
  ct_scalars(n, scalars);
  foreach (scalars[i]) begin
    msl_tb_ct_case c = new();
    num_t d = scalars[i];
    num_t k = scalars[scalars.size()-1-i];
    num_t seed = k - 1;
    num_t nonce, e, r, s;
    bit [63:0] seed_queue[$];
    for (int w = 0; w < seed_words; w++) seed_queue.push_back(seed[64*w+:64]);
    if (ec_nonce(curve, seed_queue, nonce) != 0 || nonce != k)
      msl_tb_report::error($sformatf("%s nonce of case %0d is not k", curve_name(curve), i));
    e = random_digest(curve);
    if (ec_sign(curve, d, e, k, r, s) != 0 || r == 0 || s == 0)
      msl_tb_report::error($sformatf("%s reference sign of case %0d failed", curve_name(curve), i));
    c.name  = $sformatf("%s sign key %0d", curve_name(curve), i);
    c.words = seed_queue;
    c.words.push_back(ct_blind(i));
    put_be(c.in_bytes, e, length);
    put_be(c.in_bytes, d, length);
    put_be(c.expected, r, length);
    put_be(c.expected, s, length);
    secret_num(d, length);
    cases.push_back(c);
  end
endfunction

function void ct_ecdh_cases(int curve, ref msl_tb_ct_case cases[$]);
  num_t n = ec_order(curve);
  int length = curve_bytes(curve);
  num_t scalars[$];
  ct_scalars(n, scalars);
  foreach (scalars[i]) begin
    msl_tb_ct_case c = new();
    num_t px, py, x, y;
    void'(ec_pubkey(curve, random_below(n), px, py));
    if (ec_point_mul(curve, scalars[i], px, py, x, y) != 0)
      msl_tb_report::error($sformatf("%s reference ECDH of case %0d failed", curve_name(curve), i));
    c.name = $sformatf("%s ECDH key %0d", curve_name(curve), i);
    c.words.push_back(ct_blind(i));
    put_be(c.in_bytes, px, length);
    put_be(c.in_bytes, py, length);
    put_be(c.in_bytes, scalars[i], length);
    put_be(c.expected, x, length);
    secret_num(scalars[i], length);
    cases.push_back(c);
  end
endfunction

function void ct_keygen_cases(int curve, ref msl_tb_ct_case cases[$]);
  num_t n = ec_order(curve);
  int length = curve_bytes(curve);
  num_t scalars[$];
  ct_scalars(n, scalars);
  foreach (scalars[i]) begin
    msl_tb_ct_case c = new();
    num_t qx, qy;
    if (ec_pubkey(curve, scalars[i], qx, qy) != 0)
      msl_tb_report::error($sformatf("%s reference keygen of case %0d failed", curve_name(curve), i
                           ));
    c.name = $sformatf("%s keygen key %0d", curve_name(curve), i);
    c.words.push_back(ct_blind(i));
    put_be(c.in_bytes, scalars[i], length);
    put_be(c.expected, qx, length);
    put_be(c.expected, qy, length);
    secret_num(scalars[i], length);
    cases.push_back(c);
  end
endfunction

// The u-coordinates cycle through the base point, u = 2 and two other points
// on the twist, and a random u, so the twist points meet r = 0, all-ones and
// random blinding words.
function void ct_x25519_cases(ref msl_tb_ct_case cases[$]);
  byte_queue_t keys[$];
  byte_queue_t points[$];
  byte_queue_t ones;
  byte_queue_t zeros;
  byte_queue_t alternating;
  for (int i = 0; i < 32; i++) begin
    ones.push_back(8'hFF);
    zeros.push_back(8'h00);
    alternating.push_back(8'h55);
  end
  keys.push_back(zeros);
  keys.push_back(ones);
  if (ct_all_edges) keys.push_back(alternating);
  ct_edge_count = keys.size();
  for (int i = 0; i < ct_random_keys; i++) keys.push_back(x25519_u(random_bits(256)));
  points.push_back(x25519_u(9));
  points.push_back(x25519_u(2));
  points.push_back(ct_le_bytes(256'h2da8897561b4e5e8eb7fef44424dc2a8687c498ccbcee39b859205f53ffc5c5d
                   ));
  points.push_back(ct_le_bytes(256'h0a909858a8db670002bfd989be9e448a29019d9f436b54c94eafc99c4db6622a
                   ));
  foreach (keys[i]) begin
    msl_tb_ct_case c = new();
    byte_queue_t   key;
    byte_queue_t   u = (i % 5 == 4) ? x25519_u(random_bits(255)) : points[i%5];
    c.name = $sformatf("X25519 key %0d", i);
    c.words.push_back(ct_blind(i));
    if (x25519(keys[i], u, c.expected) != 0)
      msl_tb_report::error($sformatf("reference X25519 of case %0d is all-zero", i));
    c.in_bytes = u;
    key = keys[i];
    foreach (key[b]) c.in_bytes.push_back(key[b]);
    sb.add_secret(get_be(key, 0, 32));
    cases.push_back(c);
  end
endfunction

// RSA_PUBLIC has no secret, so the sweep is over moduli, exponents and messages
function void ct_rsa_public_cases(msl_tb_rsa_key keys[$], ref msl_tb_ct_case cases[$]);
  bit [31:0] exponents[4] = '{32'd65537, 32'd3, 32'hFFFF_FFFF, 32'h8000_0001};
  int count = 4 + ct_random_keys;
  ct_edge_count = 4;
  for (int i = 0; i < count; i++) begin
    msl_tb_ct_case c = new();
    msl_tb_rsa_key key = keys[i%keys.size()];
    int length = key.field_bytes();
    bit [31:0] e = (i < 4) ? exponents[i] : (32'(rng.next()) | 32'h3);
    num_t m;
    case (i)
      1: m = key.n - 1;
      2: m = 0;
      3: m = 1;
      default: m = random_below(key.n);
    endcase
    c.name = $sformatf("%s public %0d", key.name, i);
    put_be(c.in_bytes, key.n, length);
    put_be(c.in_bytes, num_t'(e), 4);
    put_be(c.in_bytes, m, length);
    put_be(c.expected, ref_mod_exp(m, num_t'(e), key.n), length);
    cases.push_back(c);
  end
endfunction

// CRT sign of messages 0, N - 1, 1 and random ones, with both blinding words
// zero, all-ones and random, alternating between the keys in their slots
function void ct_rsa_sign_cases(msl_tb_rsa_key keys[$], int slots[$], ref msl_tb_ct_case cases[$]);
  int count;
  ct_edge_count = ct_all_edges ? 3 : 2;
  count = ct_edge_count + ct_random_keys;
  for (int i = 0; i < count; i++) begin
    msl_tb_ct_case c = new();
    msl_tb_rsa_key key = keys[i%keys.size()];
    int length = key.field_bytes();
    bit [63:0] blind = ct_blind(i);
    num_t m;
    case ((i < ct_edge_count) ? i : 3)
      0: m = 0;
      1: m = key.n - 1;
      2: m = 1;
      default: m = random_below(key.n);
    endcase
    c.name = $sformatf("%s sign %0d", key.name, i);
    c.slot = slots[i%keys.size()];
    c.words.push_back(blind);
    c.words.push_back((i % 3 == 2) ? rng.next() : blind);
    put_be(c.in_bytes, m, length);
    put_be(c.expected, key.sign(m), length);
    cases.push_back(c);
  end
endfunction

// RUN
// Entropy words go in before reset, so the block's first words are those of
// the first job.
task ct_start(msl_tb_ct_case cases[$], longint job_cycles);
  foreach (cases[i]) foreach (cases[i].words[w]) ent.words.push_back(cases[i].words[w]);
  if (!$test$plusargs("MAX_CYCLES")) max_cycles = 64'(cases.size() + 4) * job_cycles + 2_000_000;
  start();
  host.setup_queue(CT_QUEUE, 0, 4, 0);
endtask

// Requests of the job just run. Descriptor and completion slots are taken
// relative to the ring position, and every other request must use one ID.
function string ct_requests(int index, bit [63:0] sq_slot, bit [63:0] cq_slot);
  string requests = "";
  int job_id = -1;
  foreach (mem.log[k]) begin
    msl_tb_burst b = mem.log[k];
    string id_text = "Q";
    bit [63:0] addr = b.addr;
    if (b.id != 0) begin
      if (job_id < 0) job_id = b.id;
      if (b.id != job_id)
        msl_tb_report::error($sformatf("job %0d uses AXI IDs %0d and %0d", index, job_id, b.id));
      id_text = "J";
    end else begin
      addr = b.is_write ? addr - cq_slot : addr - sq_slot;
    end
    requests = {
      requests, $sformatf("%s%s%h/%0d/%0d", b.is_write ? "W" : "R", id_text, addr, b.len, b.user)
    };
    if (b.is_write) foreach (b.strb[s]) requests = {requests, $sformatf(":%h", b.strb[s])};
    requests = {requests, " "};
  end
  return requests;
endfunction

function void ct_spread(string what, string span, longint values[$], int jobs);
  longint low, high;
  if (values.size() != jobs) begin
    msl_tb_report::error($sformatf("%s: %0d of %0d jobs finished", what, values.size(), jobs));
    if (values.size() == 0) return;
  end
  low  = values[0];
  high = values[0];
  foreach (values[i]) begin
    if (values[i] < low) low = values[i];
    if (values[i] > high) high = values[i];
  end
  $display("MEASURE %s %s: min %0d max %0d spread %0d cycles over %0d jobs (%0d edge cases)", what,
           span, low, high, high - low, values.size(), ct_edge_count);
  if (high != low)
    msl_tb_report::error($sformatf("%s %s varies by %0d cycles", what, span, high - low));
endfunction

task ct_run(string what, bit [7:0] opcode, bit [7:0] size, msl_tb_ct_case cases[$],
            int job_timeout);
  int in_len = cases[0].in_bytes.size();
  int out_len = msl_tb_model::out_len(opcode, size);
  bit [63:0] in_addr = host.alloc(0, in_len, 24);
  bit [63:0] out_addr = host.alloc(0, out_len);
  longint stage_to_result[$];
  longint doorbell_to_cpl[$];
  string reference;
  foreach (cases[i]) begin
    msl_tb_ct_case c = cases[i];
    msl_tb_job job = new();
    msl_tb_job jobs[$];
    bit [7:0] status;
    string requests;
    int wrong = 0;
    bit [63:0] sq_slot = sb.qs[CT_QUEUE].sq_base + 64'(64 * host.sq_tail[CT_QUEUE]);
    bit [63:0] cq_slot = sb.qs[CT_QUEUE].cq_base + 64'(16 * host.sq_tail[CT_QUEUE]);
    job.desc = make_desc(
        opcode,
        size,
        c.slot >= 0,
        (c.slot >= 0) ? c.slot : 0,
        32'h0C70_0000 + 32'(i),
        in_addr,
        in_len,
        out_addr,
        out_len
    );
    foreach (c.in_bytes[b]) mem.poke(in_addr + 64'(b), c.in_bytes[b]);
    mem.fill(out_addr, out_len, 8'h5A);
    status = model.decode(job.desc, 0);
    if (status != 8'h00)
      msl_tb_report::error(
          $sformatf("%s: the model refuses the descriptor with %s", c.name, status_name(status)));
    job.allowed.push_back(8'h00);
    mem.log.delete();
    host.submit(CT_QUEUE, job);
    jobs.push_back(job);
    host.wait_jobs(jobs, job_timeout, what);
    if (!job.done) break;
    if (job.status != 8'h00) continue;
    foreach (c.expected[b]) if (mem.peek(out_addr + 64'(b)) != c.expected[b]) wrong++;
    if (wrong > 0)
      msl_tb_report::error($sformatf(
                           "%s: %0d of %0d result bytes differ", c.name, wrong, c.expected.size()));
    stage_to_result.push_back(job.first_result_cycle - job.first_stage_cycle);
    doorbell_to_cpl.push_back(job.cpl_cycle - job.doorbell_cycle);
    requests = ct_requests(i, sq_slot, cq_slot);
    if (reference == "") reference = requests;
    else if (requests != reference)
      msl_tb_report::error($sformatf(
                           "AXI request sequence of %s differs from the first job:\n  %s\n  %s",
                           c.name,
                           requests,
                           reference
                           ));
    msl_tb_report::info($sformatf(
                        "%s: operand read to result write %0d cycles, doorbell to completion %0d",
                        c.name,
                        stage_to_result[stage_to_result.size()-1],
                        doorbell_to_cpl[doorbell_to_cpl.size()-1]
                        ));
  end
  ct_spread(what, "first operand read to first result write", stage_to_result, cases.size());
  ct_spread(what, "doorbell to completion", doorbell_to_cpl, cases.size());
  drain();
endtask

// TESTS
task t_ct_ec(int op, int curve);
  msl_tb_ct_case cases[$];
  longint job_cycles;
  string what;
  ct_options(curve != CURVE_P256);
  case (op)
    1: begin
      ct_sign_cases(curve, cases);
      what = "sign";
    end
    3: begin
      ct_keygen_cases(curve, cases);
      what = "keygen";
    end
    default: begin
      ct_ecdh_cases(curve, cases);
      what = "ECDH";
    end
  endcase
  job_cycles = (curve == CURVE_P256) ? 150_000 : (curve == CURVE_P384) ? 350_000 : 800_000;
  ct_start(cases, job_cycles);
  ct_run($sformatf("%s %s", curve_name(curve), what), 8'(op), 8'(curve), cases,
         int'(2 * job_cycles));
endtask

task t_ct_x25519();
  msl_tb_ct_case cases[$];
  ct_options(0);
  ct_x25519_cases(cases);
  ct_start(cases, 200_000);
  ct_run("X25519", 8'h05, 8'd3, cases, 400_000);
endtask

task t_ct_rsa_public(bit [7:0] size);
  msl_tb_ct_case cases[$];
  msl_tb_rsa_key keys[$];
  longint job_cycles = (size == 8'd4) ? 60_000 : (size == 8'd5) ? 100_000 : 160_000;
  ct_options(0);
  case (size)
    8'd4: begin
      keys.push_back(rsa_key("rsa2048"));
      keys.push_back(rsa_key("rsa2047"));
    end
    8'd5: keys.push_back(rsa_key("rsa3071"));
    default: keys.push_back(rsa_key("rsa4095"));
  endcase
  ct_rsa_public_cases(keys, cases);
  ct_start(cases, job_cycles);
  ct_run($sformatf("RSA-%0d public", 8 * keys[0].field_bytes()), 8'h07, size, cases,
         int'(2 * job_cycles));
endtask

task t_ct_rsa_sign();
  msl_tb_ct_case cases[$];
  msl_tb_rsa_key keys[$];
  int slots[$] = '{2, 3};
  ct_options(1);
  keys.push_back(rsa_key("rsa2048"));
  keys.push_back(rsa_key("rsa2047"));
  ct_rsa_sign_cases(keys, slots, cases);
  ct_start(cases, 400_000);
  foreach (keys[k]) begin
    key_load_at(slots[k], 8'd4, keys[k].load_bytes(), 8'h00, {"KEY_LOAD ", keys[k].name});
    if (msl_tb_report::errors > 0) begin
      msl_tb_report::error("no RSA key loaded, the sweep is not run");
      return;
    end
  end
  ct_run("RSA-2048 CRT sign", 8'h06, 8'd4, cases, 800_000);
endtask
