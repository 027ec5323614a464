// SIGN THROUGHPUT
// The same queues, keys and memory timing run at every engine count.
// Completions come in rounds of up to four, so the rate is taken over a whole
// number of rounds from the end of the first round, while every engine still
// has a job waiting. A build of fewer engines needs fewer jobs after the
// window, and +SCALING_SIGNS=n gives the number of signs, spread over the
// queues in turn. With +SCALING_LONG=n, four more queues, one per function,
// hold n RSA_PUBLIC jobs at 4,096 bits each and are rung ahead of the signs.
//
// +SCALING_LONG_KIND=sign2048 or sign4096 makes the long jobs RSA CRT signs
// on a key loaded into a slot of the long queues' functions. They go to
// +SCALING_LONG_QUEUES queues (2 by default) with a queue cap of 1, and are
// rung once +SCALING_LONG_AFTER signs have completed (one round by default),
// so the window holds them and fewer engines than the build has.
localparam longint SIGN_PROGRAM_CYCLES = 50_000;
localparam longint PUBLIC_4096_PROGRAM_CYCLES = 67_600;
localparam longint RSA_SIGN_2048_PROGRAM_CYCLES = 196_500;
localparam longint RSA_SIGN_4096_PROGRAM_CYCLES = 1_577_500;
localparam int LONG_QUEUE = 50;
localparam int LONG_SLOT = 2;

// RSA_PUBLIC at 4,096 bits, submitted without waiting for it
function msl_tb_job long_job(int q, msl_tb_rsa_key key, output num_t result);
  int f = sb.qs[q].func;
  int length = key.field_bytes();
  num_t m = random_below(key.n);
  byte_queue_t in_bytes;
  bit [63:0] in_addr;
  bit [63:0] out_addr;
  bit [7:0] status;
  msl_tb_job job = new();
  put_be(in_bytes, key.n, length);
  put_be(in_bytes, num_t'(key.e), 4);
  put_be(in_bytes, m, length);
  in_addr = host.alloc(f, in_bytes.size());
  out_addr = host.alloc(f, length);
  job.desc = make_desc(8'h07, key.size, 0, 0, 32'(rng.next()), in_addr, in_bytes.size(), out_addr,
                       length);
  foreach (in_bytes[i]) mem.poke(in_addr + 64'(i), in_bytes[i]);
  status = model.decode(job.desc, f);
  if (status == 8'h00) status = msl_tb_model::rsa_public_status(key.size, key.n, key.e, m);
  job.allowed.push_back(status);
  result = ref_mod_exp(m, num_t'(key.e), key.n);
  return job;
endfunction

function longint program_cycles(msl_tb_job job);
  if (job.is_sign) return SIGN_PROGRAM_CYCLES;
  if (job.desc.opcode == 8'h06)
    return (job.desc.size == 8'd4) ? RSA_SIGN_2048_PROGRAM_CYCLES : RSA_SIGN_4096_PROGRAM_CYCLES;
  return PUBLIC_4096_PROGRAM_CYCLES;
endfunction

// Engine cycles of a job inside [from, to], taking its run as the program
// length before its first result write
function longint busy_inside(msl_tb_job job, longint from, longint to);
  longint run_end = job.first_result_cycle;
  longint run_start = run_end - program_cycles(job);
  if (run_end < 0) return 0;
  if (run_start < from) run_start = from;
  if (run_end > to) run_end = to;
  return (run_end > run_start) ? run_end - run_start : 0;
endfunction

function int signs_done(msl_tb_job jobs[$]);
  int count = 0;
  foreach (jobs[i]) if (jobs[i].done) count++;
  return count;
endfunction

// A P-256 sign must complete while each RSA sign runs, because the long
// queues hold fewer engines than the build has.
function void check_signs_flow(msl_tb_job jobs[$], msl_tb_job long_jobs[$]);
  foreach (long_jobs[j]) begin
    longint run_end = long_jobs[j].first_result_cycle;
    longint run_start = run_end - program_cycles(long_jobs[j]);
    int during = 0;
    int later = 0;
    if (run_end < 0) continue;
    foreach (jobs[i]) begin
      if (!jobs[i].done) continue;
      if (jobs[i].cpl_cycle > run_start && jobs[i].cpl_cycle < run_end) during++;
      if (jobs[i].cpl_cycle >= run_end) later++;
    end
    if (during == 0 && later > 0)
      msl_tb_report::error($sformatf(
                           "no P-256 sign completed while %s ran, %0d completed after it",
                           long_jobs[j].describe(),
                           later
                           ));
  end
endfunction

task t_scaling();
  int funcs[4] = '{0, 5, 17, 40};
  int per_queue = 2;
  int signs;
  int long_per_queue = 0;
  int long_queues;
  int long_after;
  int long_bits = 0;
  string long_kind = "public4096";
  msl_tb_rsa_key key;
  msl_tb_job jobs[$];
  msl_tb_job long_jobs[$];
  num_t long_results[$];
  longint done_at[$];
  longint busy;
  longint long_busy;
  int first, last;
  real rate;
  void'($value$plusargs("SCALING_PER_QUEUE=%d", per_queue));
  void'($value$plusargs("SCALING_LONG=%d", long_per_queue));
  void'($value$plusargs("SCALING_LONG_KIND=%s", long_kind));
  long_queues = 4;
  if (long_kind == "sign2048") long_bits = 2048;
  else if (long_kind == "sign4096") long_bits = 4096;
  else if (long_kind != "public4096")
    msl_tb_report::error($sformatf("unknown long job kind '%s'", long_kind));
  if (long_bits > 0) long_queues = 2;
  void'($value$plusargs("SCALING_LONG_QUEUES=%d", long_queues));
  long_after = num_engines;
  void'($value$plusargs("SCALING_LONG_AFTER=%d", long_after));
  signs = 16 * per_queue;
  void'($value$plusargs("SCALING_SIGNS=%d", signs));
  if (long_bits > 0)
    max_cycles = 64'(signs) * 70_000 + 64'(long_per_queue * long_queues) *
        ((long_bits == 2048) ? 240_000 : 1_640_000) + 300_000;
  else max_cycles = 64'(signs) * 70_000 + 64'(long_per_queue) * 4 * 90_000 + 200_000;
  start();
  for (int i = 0; i < 16; i++) host.setup_queue(3 * i + 1, funcs[i%4], 3, 1, 1, 4);

  // long jobs first, at the head of their own queues
  if (long_per_queue > 0 && long_bits == 0) begin
    key = rsa_key("rsa4095");
    for (int i = 0; i < 4; i++) host.setup_queue(LONG_QUEUE + i, funcs[i], 3, 1, 1, 4);
    for (int k = 0; k < long_per_queue; k++) begin
      for (int i = 0; i < 4; i++) begin
        num_t result;
        msl_tb_job job = long_job(LONG_QUEUE + i, key, result);
        long_jobs.push_back(job);
        long_results.push_back(result);
        host.put_desc(LONG_QUEUE + i, job);
      end
    end
    for (int i = 0; i < 4; i++) host.ring(LONG_QUEUE + i);
  end

  // RSA key in a slot of the long queues' functions
  if (long_per_queue > 0 && long_bits > 0) begin
    bit [63:0] owners = '0;
    string key_name = "rsa4095";
    if (long_bits == 2048) key_name = "rsa2048";
    key = rsa_key(key_name);
    for (int i = 0; i < long_queues; i++) begin
      host.setup_queue(LONG_QUEUE + i, funcs[i%4], 3, 1, 1, 1);
      owners |= 64'h1 << funcs[i%4];
    end
    host.setup_queue(OPS_QUEUE, 0, 3, 1, 1, 8);
    key_load_at(LONG_SLOT, key.size, key.load_bytes(), 8'h00, $sformatf(
                "KEY_LOAD RSA-%0d", long_bits), owners);
    // RSA signs take two entropy words between the signs' runs of six
    sb.nonce_search = 1;
  end

  for (int k = 0; k < signs; k++) begin
    msl_tb_job job = sign_job(3 * (k % 16) + 1, random_key(), rng.wide256());
    jobs.push_back(job);
    host.put_desc(3 * (k % 16) + 1, job);
  end
  for (int i = 0; i < 16 && i < signs; i++) host.ring(3 * i + 1);

  // RSA signs rung between the signs
  if (long_per_queue > 0 && long_bits > 0) begin
    while (signs_done(jobs) < long_after && cycle < max_cycles) cycles(16);
    ops_batch();
    for (int k = 0; k < long_per_queue; k++) begin
      for (int i = 0; i < long_queues; i++) begin
        bit [255:0] digest;
        num_t m = pkcs1_message(key.field_bytes(), digest);
        rsa_sign_job(key, LONG_QUEUE + i, LONG_SLOT, m, 8'h00, $sformatf(
                     "RSA-%0d sign %0d on queue %0d", long_bits, k, LONG_QUEUE + i), digest, 1);
      end
    end
    foreach (ops_pending[i]) long_jobs.push_back(ops_pending[i].job);
  end

  host.wait_jobs(jobs, int'(max_cycles), "scaling");
  if (long_bits > 0) begin
    ops_wait();
    foreach (extra_sig_lines[i]) sb.sig_lines.push_back(extra_sig_lines[i]);
  end else begin
    host.wait_jobs(long_jobs, int'(max_cycles), "long jobs beside the signs");
  end

  // Staging IDs name the engine, so a build cannot run on more engines than
  // it claims.
  foreach (jobs[i]) begin
    if (jobs[i].stage_id >= 1 && (jobs[i].stage_id - 1) / 2 >= num_engines)
      msl_tb_report::error($sformatf(
                           "%s staged with ID %0d at NUM_ENGINES=%0d",
                           jobs[i].describe(),
                           jobs[i].stage_id,
                           num_engines
                           ));
    if (jobs[i].done && jobs[i].status == 8'h00) done_at.push_back(jobs[i].cpl_cycle);
  end

  // results of the long jobs
  foreach (long_results[i]) begin
    int length = msl_tb_model::field_bytes(long_jobs[i].desc.size);
    byte_queue_t out_bytes;
    if (!long_jobs[i].done || long_jobs[i].status != 8'h00) continue;
    for (int b = 0; b < length; b++)
    out_bytes.push_back(mem.peek(long_jobs[i].desc.out_addr + 64'(b)));
    if (get_be(out_bytes, 0, length) != long_results[i])
      msl_tb_report::error($sformatf("%s: RSA_PUBLIC result differs", long_jobs[i].describe()));
  end
  if (long_bits > 0 && long_queues < num_engines) check_signs_flow(jobs, long_jobs);

  done_at.sort();
  first = 3;
  last  = first + 4 * ((done_at.size() - num_engines - first) / 4);
  if (done_at.size() != jobs.size() || last <= first) begin
    msl_tb_report::error(
        $sformatf(
        "scaling: %0d of %0d signs completed, too few to measure", done_at.size(), jobs.size()));
  end else begin
    rate = 1.0e6 * real'(last - first) / real'(done_at[last] - done_at[first]);
    busy = 0;
    long_busy = 0;
    foreach (jobs[i]) busy += busy_inside(jobs[i], done_at[first], done_at[last]);
    foreach (long_jobs[i]) long_busy += busy_inside(long_jobs[i], done_at[first], done_at[last]);
    if (long_bits > 0)
      $display(
          "MEASURE P-256 signs per million cycles beside %0d RSA-%0d CRT signs on %0d queues at NUM_ENGINES=%0d: %0.2f (%0d completions in %0d cycles, %0d signs)",
          long_jobs.size(), long_bits, long_queues, num_engines, rate, last - first,
          done_at[last] - done_at[first], jobs.size());
    else if (long_per_queue > 0)
      $display(
          "MEASURE P-256 signs per million cycles beside %0d RSA_PUBLIC 4096 jobs at NUM_ENGINES=%0d: %0.2f (%0d completions in %0d cycles, %0d signs)",
          long_jobs.size(), num_engines, rate, last - first, done_at[last] - done_at[first],
          jobs.size());
    else
      $display(
          "MEASURE P-256 signs per million cycles at NUM_ENGINES=%0d: %0.2f (%0d completions in %0d cycles, %0d signs)",
          num_engines, rate, last - first, done_at[last] - done_at[first], jobs.size());
    $display(
        "MEASURE engine busy fraction over the same cycles at NUM_ENGINES=%0d: %0.3f (program length before each first result write)",
        num_engines, real'(busy + long_busy) /
        (real'(num_engines) * real'(done_at[last] - done_at[first])));
    if (long_bits > 0)
      $display(
          "MEASURE engine cycles of the window held by RSA signs: %0.3f, P-256 signs busy %0.3f of the rest",
          real'(long_busy) / (real'(num_engines) * real'(done_at[last] - done_at[first])),
          real'(busy) / (real'(num_engines) * real'(done_at[last] - done_at[first]) -
          real'(long_busy)));
  end
  if (sb.nonce_searched > 0)
    msl_tb_report::info(
        $sformatf(
        "%0d signatures matched entropy words away from their fetch order", sb.nonce_searched));
  write_signatures("scaling");
  drain();
endtask

// STAGE HELPERS
localparam int VICTIM = 3;
localparam int OTHER = 9;
localparam bit [63:0] BUFFER_OFFSET = 64'h4000_0000;

int worst_flr_latency;
bit [15:0] saved_generation[32];  // read ahead of a case that cannot wait for the reads
string worst_flr_case = "none";
msl_tb_job load_job;
longint load_compute_cycles = -1;

function bit [63:0] buffers_of(int f);
  return func_base(f) + BUFFER_OFFSET;
endfunction

// A job whose function is reset before it ends
function msl_tb_job victim(msl_tb_job job);
  job.allowed.delete();
  job.cpl_rule = msl_tb_job::CPL_FORBIDDEN;
  return job;
endfunction

function msl_tb_job tampered(msl_tb_job job);
  job.allowed.delete();
  job.allowed.push_back(8'h0E);
  return job;
endfunction

task wait_until_staged(msl_tb_job job, string what);
  longint start_wait = cycle;
  while (job.first_stage_cycle < 0 && cycle - start_wait < 20_000) cycles(1);
  if (job.first_stage_cycle < 0)
    msl_tb_report::error($sformatf("%s: %s never read its operands", what, job.describe()));
endtask

task wait_until_fetched(msl_tb_job job, string what);
  longint start_wait = cycle;
  while (!job.fetched && cycle - start_wait < 20_000) cycles(1);
  if (!job.fetched) msl_tb_report::error($sformatf("%s: %s never fetched", what, job.describe()));
endtask

task wait_until_result(msl_tb_job job, string what);
  longint start_wait = cycle;
  while (job.first_result_cycle < 0 && cycle - start_wait < 200_000) cycles(1);
  if (job.first_result_cycle < 0)
    msl_tb_report::error($sformatf("%s: %s wrote no result", what, job.describe()));
endtask

task wait_until_cpl_issued(msl_tb_job job, string what);
  longint start_wait = cycle;
  while (job.cpl_aw_cycle < 0 && cycle - start_wait < 20_000) cycles(1);
  if (job.cpl_aw_cycle < 0)
    msl_tb_report::error($sformatf("%s: no completion write for %s", what, job.describe()));
endtask

task submit_staged(int q, msl_tb_job job, string what);
  host.submit(q, job);
  wait_until_staged(job, what);
endtask

function msl_tb_job other_sign(int q, int slot = -1);
  return sign_job(q, random_key(), rng.wide256(), slot);
endfunction

function void record_flr(int f, string what);
  $display("MEASURE flr_done[%0d] after flr_req, %s: %0d cycles", f, what, ep.flr_latency[f]);
  if (ep.flr_latency[f] > worst_flr_latency) begin
    worst_flr_latency = ep.flr_latency[f];
    worst_flr_case = what;
  end
endfunction

// FLR of a set of functions. After each flr_done every write of the function
// must have its response, and no write beat that went valid after the
// request may enable a byte.
task reset_functions(bit [63:0] mask, string what);
  longint start_wait;
  longint request;
  // The host stops reading the rings of the reset functions, because a CQ_HEAD
  // write after flr_done would leave the queue block off its reset value.
  for (int q = 0; q < 64; q++) begin
    if (sb.qs[q].active && (mask[0] || mask[sb.qs[q].func])) begin
      sb.qs[q].freeze(cycle + 1);
      host.consume[q] = 0;
    end
  end
  for (int f = 0; f < 64; f++) if (mask[f]) ep.request_flr(f);
  request = cycle + 1;
  start_wait = cycle;
  cycles(1);
  while ((ep.flr_pending & mask) != 0 && cycle - start_wait < 6000) begin
    cycles(1);
    for (int f = 0; f < 64; f++) begin
      if (mask[f] && ep.flr_done_cycle[f] >= 0 && ep.flr_done_cycle[f] >= cycle - 1) begin
        cycles(2);
        if (mem.writes_open(func_base(f), func_base(f) + FUNC_WINDOW) != 0)
          msl_tb_report::error($sformatf("%s: write of function %0d unanswered at flr_done", what, f
                               ));
      end
    end
  end
  for (int f = 0; f < 64; f++) begin
    if (!mask[f]) continue;
    if (ep.flr_pending[f]) msl_tb_report::error($sformatf("%s: no flr_done[%0d]", what, f));
    else record_flr(f, what);
  end

  // late requests and write beats
  cycles(300);
  for (int f = 0; f < 64; f++) begin
    if (!mask[f] || ep.flr_pending[f]) continue;
    if (requests_after(f, ep.flr_done_cycle[f]) != 0)
      msl_tb_report::error($sformatf("%s: AXI request of function %0d after flr_done", what, f));
    foreach (mem.log[i]) begin
      msl_tb_burst b = mem.log[i];
      if (!b.is_write || b.user != f) continue;
      foreach (b.strb[k])
      if (b.shown[k] > request + 16 && b.strb[k] != 0)
        msl_tb_report::error($sformatf(
                             "%s: write beat %0d of %s went valid %0d cycles after the FLR with WSTRB %h",
                             what,
                             k,
                             b.describe(),
                             b.shown[k] - request,
                             b.strb[k]
                             ));
    end
  end
endtask

// Generations of the slots that a reset of mask must zeroize, FFFF for the
// others
task slot_generations(bit [63:0] mask, output bit [15:0] generation[32]);
  for (int s = 0; s < 32; s++) begin
    generation[s] = 16'hFFFF;
    if (model.slot_state[s] != SLOT_EMPTY && (mask[0] || (model.slot_owner[s] & mask) != 0))
      slot_generation(s, generation[s]);
  end
endtask

// Queue blocks of the reset functions are back at their reset values, and
// every slot they own is empty with a new generation.
task check_after_reset(bit [63:0] mask, bit [15:0] generation[32], string what);
  for (int q = 0; q < 64; q++) begin
    msl_tb_qstate st = sb.qs[q];
    int page = mask[0] ? 0 : st.func;
    if (!st.active || !(mask[0] || mask[st.func])) continue;
    foreach (st.jobs[i]) if (!st.jobs[i].done) st.jobs[i].dropped = 1;
    for (int off = 0; off < 32; off += 4)
    host.expect_reg(qreg_addr(page, q, off), (off == REG_STATUS) ? 32'h0001_0000 : 0, '1, $sformatf(
                    "%s: queue %0d offset %0h", what, q, off));
  end
  for (int f = 0; f < 64; f++) if (mask[f]) model.flr(f);
  for (int s = 0; s < 32; s++) begin
    bit [15:0] now;
    expect_slot(s, model.slot_status_low(s), what);
    if (generation[s] == 16'hFFFF) continue;
    slot_generation(s, now);
    if (now == generation[s])
      msl_tb_report::error($sformatf("%s: generation of SLOT_STATUS[%0d] unchanged", what, s));
  end
endtask

// Only sign jobs get a zeroed result buffer
function void check_untouched(msl_tb_job job, string what);
  if (!job.is_sign) return;
  for (int i = 0; i < int'(job.desc.out_len); i++) begin
    if (mem.peek(job.desc.out_addr + 64'(i)) != 0) begin
      msl_tb_report::error($sformatf("%s: result buffer of %s written", what, job.describe()));
      return;
    end
  end
endfunction

// KEY_LOAD that is waited for, measuring its last key read beat to its
// completion write the first time
task load_slot(int slot, bit [63:0] owner);
  msl_tb_job jobs[$];
  bit [255:0] d = random_key();
  key_load(0, slot, d, owner, 8'h00, 0);
  jobs.push_back(sb.qs[0].jobs[sb.qs[0].jobs.size()-1]);
  host.wait_jobs(jobs, 200_000, "KEY_LOAD");
  model.load_done(slot, d, jobs[0].status == 8'h00);
  if (load_compute_cycles < 0 && key_read_done(jobs[0]) > 0) begin
    load_compute_cycles = jobs[0].cpl_aw_cycle - key_read_done(jobs[0]);
    $display("MEASURE KEY_LOAD P-256, last key read beat to completion write: %0d cycles",
             load_compute_cycles);
  end
endtask

function longint key_read_done(msl_tb_job job);
  foreach (mem.log[i])
  if (!mem.log[i].is_write && mem.log[i].id == 9 &&
      mem.log[i].addr < job.desc.in_addr + 64'd32 &&
      mem.log[i].addr + 64'((mem.log[i].len + 1) * 16) > job.desc.in_addr)
    return mem.log[i].done_cycle;
  return -1;
endfunction

// KEY_LOAD left running until it has its key and is halfway through its
// constants
task start_load(int slot, bit [63:0] owner, bit [7:0] expected, string what);
  longint start_wait = cycle;
  longint done_at;
  key_load(0, slot, random_key(), owner, expected, 0);
  load_job = sb.qs[0].jobs[sb.qs[0].jobs.size()-1];
  do begin
    cycles(1);
    done_at = key_read_done(load_job);
  end while (done_at <= 0 && cycle - start_wait < 20_000);
  if (done_at <= 0) msl_tb_report::error($sformatf("%s: KEY_LOAD never read its key", what));
  while (cycle < done_at + load_compute_cycles / 2) cycles(1);
  if (load_job.cpl_aw_cycle >= 0)
    msl_tb_report::error($sformatf("%s: KEY_LOAD completed before the event", what));
endtask

// Queues and slots of the victim set up again, and a slot job of another
// owner on the zeroized shared slot is refused. The refusal is sent from a
// queue of its own, because completions leave a queue in ring order and
// queue 12 holds running signs.
task victim_again(string what);
  msl_tb_job jobs[$];
  host.setup_queue(5, VICTIM, 3);
  host.setup_queue(6, VICTIM, 3);
  if (!sb.qs[12].active || sb.qs[12].flr_frozen) host.setup_queue(12, OTHER, 4, 1, 1, 8);
  if (!sb.qs[13].active || sb.qs[13].flr_frozen) host.setup_queue(13, OTHER, 2);
  if (model.slot_state[1] == SLOT_EMPTY) begin
    jobs.push_back(sign_job(13, 0, rng.wide256(), 1));
    host.submit(13, jobs[0]);
    host.wait_jobs(jobs, 20_000, $sformatf("%s: slot job on a zeroized slot", what));
    load_slot(1, (64'h1 << VICTIM) | (64'h1 << OTHER));
  end
  if (model.slot_state[2] == SLOT_EMPTY) load_slot(2, 64'h1 << OTHER);
  if (model.slot_state[3] == SLOT_EMPTY) load_slot(3, 64'h1 << VICTIM);
endtask

// One FLR of the victim function with its job at a known stage
task flr_case(string what, msl_tb_job job, bit untouched = 1, bit generations_read = 0);
  bit [15:0] generation[32];
  bit [63:0] mask = 64'h1 << VICTIM;
  if (generations_read) generation = saved_generation;
  else slot_generations(mask, generation);
  reset_functions(mask, what);
  check_after_reset(mask, generation, what);
  if (untouched && job.desc.out_len != 0) check_untouched(job, what);
  victim_again(what);
endtask

// FUNCTION RESET AT EVERY STAGE OF A JOB
// The victim function has queues 5 and 6. Slot 1 is shared with function
// OTHER, slot 2 belongs to OTHER alone and slot 3 to the victim alone.
task t_flr_stages();
  msl_tb_job others[$];
  msl_tb_job job;
  bit [15:0] generation[32];
  bit covered[4];
  int round = 0;
  int f = VICTIM;
  max_cycles = 3_000_000;
  sb.nonce_search = 1;
  mem.rd_lat_min = 4;
  mem.rd_lat_max = 12;
  mem.wr_lat_min = 2;
  mem.wr_lat_max = 10;
  start();
  host.setup_queue(0, 0, 4, 1, 1, 8);
  host.setup_queue(8, 0, 4, 1, 1, 8);
  victim_again("setup");

  // the victim runs on each engine in turn beside three other jobs
  while (round < 4 || (!(covered[0] && covered[1] && covered[2] && covered[3]) && round < 6)) begin
    string what;
    others.delete();
    for (int k = 0; k < 4; k++) begin
      int q = (k % 2) ? 12 : 8;
      if (k == round % 4) begin
        job = victim(sign_job(5, random_key(), rng.wide256(), (round % 2) ? 3 : -1));
        submit_staged(5, job, "victim to run");
      end else begin
        others.push_back(other_sign(q, (k == 3) ? 2 : -1));
        submit_staged(q, others[others.size()-1], "other to run");
      end
    end
    cycles(3000);
    if (job.stage_id < 1 || job.stage_id > 8) begin
      msl_tb_report::error($sformatf("victim read its operands with ID %0d", job.stage_id));
      what = "running";
    end else begin
      covered[(job.stage_id-1)/2] = 1;
      what = $sformatf("running on engine %0d", (job.stage_id - 1) / 2);
    end
    if (mem.reads_open(job.desc.in_addr, job.desc.in_addr + 64'd64) != 0)
      msl_tb_report::error($sformatf("%s: operand reads still open", what));
    flr_case(what, job);

    // a further stage while the others run on
    case (round)
      0: begin
        mem.add_slow(sq_base_of(f, 5), sq_base_of(f, 5) + 64'h1000, 700);
        job = victim(sign_job(5, random_key(), rng.wide256()));
        host.submit(5, job);
        wait_until_fetched(job, "descriptor read");
        cycles(50);
        if (mem.reads_open(sq_base_of(f, 5), sq_base_of(f, 5) + 64'h1000) == 0)
          msl_tb_report::error("descriptor read: no read open at the FLR");
        flr_case("descriptor read outstanding", job);
        mem.slow_rules.delete();

        // a job that needs no engine, so its completion comes at once
        mem.add_slow_write(cq_base_of(f, 6), cq_base_of(f, 6) + 64'h1000, 700);
        job = control_job(6, f);
        job.cpl_rule = msl_tb_job::CPL_OPTIONAL;
        host.submit(6, job);
        wait_until_cpl_issued(job, "completion write");
        cycles(5);
        flr_case("completion write in flight", job);
        mem.slow_wr_rules.delete();
      end
      1: begin
        mem.add_slow(buffers_of(f), buffers_of(f) + 64'h4000_0000, 700);
        job = victim(sign_job(6, random_key(), rng.wide256()));
        host.submit(6, job);
        wait_until_staged(job, "staging");
        cycles(50);
        if (mem.reads_open(job.desc.in_addr, job.desc.in_addr + 64'd64) == 0)
          msl_tb_report::error("staging: no operand read open at the FLR");
        flr_case("staging with operand reads outstanding", job);
        mem.slow_rules.delete();
      end
      2: begin
        // a KEY_LOAD of the PF onto a slot the victim may use
        // A load whose slot has turned VALID before the FLR reaches the key
        // store keeps SUCCESS. That moment cannot be seen at the ports, so
        // either status is taken, and the slot must be empty afterwards.
        // The slot generations are read first, because reading them takes
        // longer than the load has left.
        slot_generations(64'h1 << VICTIM, saved_generation);
        start_load(4, (64'h1 << VICTIM) | 64'h1, 8'h0D, "KEY_LOAD");
        load_job.allowed.push_back(8'h00);
        flr_case("KEY_LOAD computing its constants", load_job, 1, 1);
        begin
          msl_tb_job jobs[$];
          jobs.push_back(load_job);
          host.wait_jobs(jobs, 20_000, "KEY_LOAD cancelled by an FLR");
        end
        expect_slot(4, 16'h0000, "after an FLR during its load");
      end
      3: begin
        // every context holds a job of another function
        for (int k = 0; k < 5; k++) begin
          int q = (k % 2) ? 12 : 8;
          others.push_back(other_sign(q));
          submit_staged(q, others[others.size()-1], "context filler");
        end
        job = victim(sign_job(5, random_key(), rng.wide256()));
        host.submit(5, job);
        wait_until_fetched(job, "waiting for a context");
        cycles(1000);
        if (job.first_stage_cycle >= 0)
          msl_tb_report::error("waiting for a context: the victim was staged");
        flr_case("waiting for a context", job);
      end
      default: ;
    endcase
    host.wait_jobs(others, 400_000, "other functions beside the FLR");
    round++;
  end

  // unloading with write responses outstanding
  others.delete();
  for (int k = 0; k < 3; k++) begin
    int q = (k % 2) ? 12 : 8;
    others.push_back(other_sign(q));
    submit_staged(q, others[others.size()-1], "other beside unload");
  end
  mem.add_slow_write(buffers_of(f), buffers_of(f) + 64'h4000_0000, 700);
  job = victim(sign_job(5, random_key(), rng.wide256()));
  host.submit(5, job);
  wait_until_result(job, "unload");
  mem.w_ready_pct = 10;
  cycles(2);
  if (mem.writes_open(job.desc.out_addr, job.desc.out_addr + 64'd64) == 0)
    msl_tb_report::error("unload: no result write open at the FLR");
  flr_case("unloading with write responses outstanding", job, 0);
  mem.w_ready_pct = 100;
  mem.slow_wr_rules.delete();
  host.wait_jobs(others, 400_000, "other functions beside the unload");

  // two functions at once while the PF's jobs run on
  begin
    msl_tb_job job_a, job_b;
    msl_tb_job left[$];
    bit [63:0] both = (64'h1 << VICTIM) | (64'h1 << OTHER);
    string what = "two functions at once";
    longint fall;
    others.delete();
    for (int k = 0; k < 2; k++) begin
      others.push_back(other_sign(8));
      submit_staged(8, others[k], "PF beside two FLRs");
    end
    job_a = victim(sign_job(12, 0, rng.wide256(), 2));
    submit_staged(12, job_a, "second victim");
    mem.add_slow(buffers_of(f), buffers_of(f) + 64'h4000_0000, 600);
    job_b = victim(sign_job(5, 0, rng.wide256(), 1));
    submit_staged(5, job_b, "first victim");
    cycles(20);
    slot_generations(both, generation);
    reset_functions(both, what);
    mem.slow_rules.delete();
    check_after_reset(both, generation, what);
    check_untouched(job_a, what);
    check_untouched(job_b, what);
    victim_again(what);

    // a falling func_enable drops the job in flight and keeps the rest
    what = "falling func_enable";
    host.write(reg_addr(0, REG_FUNC_CAP + 4 * OTHER), 32'd1);
    job_a = victim(sign_job(12, random_key(), rng.wide256()));
    submit_staged(12, job_a, "running at the disable");
    for (int k = 0; k < 3; k++) begin
      left.push_back((k == 2) ? other_sign(12, 2) : control_job(12, OTHER));
      host.submit(12, left[k]);
    end
    cycles(2000);
    sb.qs[12].freeze(cycle + 1);
    ep.func_enable[OTHER] = 0;
    fall = cycle + 1;
    cycles(1500);
    if (requests_after(OTHER, fall + 100) != 0)
      msl_tb_report::error($sformatf("%s: AXI request of the disabled function", what));
    foreach (left[i])
    if (left[i].fetched)
      msl_tb_report::error($sformatf("%s: %s fetched beyond the cap", what, left[i].describe()));
    host.expect_reg(qreg_addr(OTHER, 12, REG_SQ_BASE_LO), sq_base_of(OTHER, 12) & 64'hFFFF_FFFF, '1,
                    "SQ_BASE_LO kept with the function disabled");
    host.expect_reg(qreg_addr(OTHER, 12, REG_CONFIG), 32'h0000_0304, '1,
                    "CONFIG kept with the function disabled");
    for (int s = 1; s <= 3; s++)
    expect_slot(s, model.slot_status_low(s), "kept with the function disabled");
    // The function had an FLR just before, so only a pulse after the fall counts
    if (ep.flr_done_cycle[OTHER] >= fall)
      msl_tb_report::error("flr_done for a falling func_enable");
    check_untouched(job_a, what);
    job_a.dropped = 1;
    sb.qs[12].flr_frozen = 0;
    sb.qs[12].frozen_cycle = -1;
    ep.func_enable[OTHER] = 1;
    host.wait_jobs(left, 400_000, "jobs left in the ring at the disable");
    host.expect_reg(qreg_addr(OTHER, 12, REG_STATUS), 32'(host.sq_tail[12]) | 32'h0001_0000,
                    32'h0001_0FFF, "SQ_HEAD after the dropped job");
    host.write(reg_addr(0, REG_FUNC_CAP + 4 * OTHER), 32'd16);
    host.wait_jobs(others, 400_000, "PF beside two FLRs");
  end

  // Two functions at once with slow memory behind every unit. The other
  // function unloads with slow write responses and has its completion write
  // behind them, and the victim stages with operand reads outstanding and
  // fetches a descriptor from a slow ring. Both are served in one set.
  begin
    msl_tb_job job_a, job_b, job_c;
    bit [63:0] both = (64'h1 << VICTIM) | (64'h1 << OTHER);
    string what = "two functions at once, slow memory behind every unit";
    slot_generations(both, generation);
    mem.add_slow_write(buffers_of(OTHER), buffers_of(OTHER) + 64'h4000_0000, 700);
    mem.add_slow_write(cq_base_of(OTHER, 12), cq_base_of(OTHER, 12) + 64'h1000, 700);
    job_a = victim(sign_job(12, random_key(), rng.wide256()));
    host.submit(12, job_a);
    wait_until_result(job_a, what);
    mem.add_slow(buffers_of(f), buffers_of(f) + 64'h4000_0000, 700);
    mem.add_slow(sq_base_of(f, 6), sq_base_of(f, 6) + 64'h1000, 700);
    job_b = victim(sign_job(5, random_key(), rng.wide256()));
    host.submit(5, job_b);
    job_c = victim(sign_job(6, random_key(), rng.wide256()));
    host.submit(6, job_c);
    wait_until_staged(job_b, what);
    cycles(50);
    if (mem.reads_open(job_b.desc.in_addr, job_b.desc.in_addr + 64'd64) == 0)
      msl_tb_report::error($sformatf("%s: no operand read open at the FLR", what));
    if (mem.writes_open(job_a.desc.out_addr, job_a.desc.out_addr + 64'd64) == 0)
      msl_tb_report::error($sformatf("%s: no result write open at the FLR", what));
    if (mem.reads_open(sq_base_of(f, 6), sq_base_of(f, 6) + 64'h1000) == 0)
      msl_tb_report::error($sformatf("%s: no descriptor read open at the FLR", what));
    reset_functions(both, what);
    mem.slow_rules.delete();
    mem.slow_wr_rules.delete();
    check_after_reset(both, generation, what);
    check_untouched(job_b, what);
    check_untouched(job_c, what);
    victim_again(what);
  end

  // the PF, with jobs of every function in flight
  for (int k = 0; k < 3; k++) begin
    int q = (k == 0) ? 5 : (k == 1) ? 12 : 8;
    job = victim(sign_job(q, random_key(), rng.wide256(), (k == 1) ? 2 : -1));
    submit_staged(q, job, "PF reset");
  end
  cycles(2000);
  slot_generations(1, generation);
  reset_functions(1, "the PF");
  for (int g = 1; g < 64; g++)
    if (ep.flr_done_cycle[g] > ep.flr_req_cycle[0])
      msl_tb_report::error($sformatf("flr_done[%0d] for a PF reset", g));
  check_after_reset(1, generation, "the PF");
  host.expect_reg(reg_addr(0, REG_QUEUE_BIND + 4 * 12), 32'h0004_0100, '1,
                  "QUEUE_BIND after the PF reset");
  host.expect_reg(reg_addr(0, REG_FUNC_CAP + 4 * OTHER), 32'd16, '1, "FUNC_CAP after the PF reset");
  for (int q = 0; q < 64; q++) sb.qs[q].active = 0;

  // everything works again
  host.setup_queue(0, 0, 4, 1, 1, 8);
  host.setup_queue(8, 0, 4, 1, 1, 8);
  victim_again("after the PF reset");
  others.delete();
  others.push_back(other_sign(5, 1));
  others.push_back(other_sign(12, 1));
  others.push_back(other_sign(8));
  host.submit(5, others[0]);
  host.submit(12, others[1]);
  host.submit(8, others[2]);
  host.wait_jobs(others, 400_000, "after the PF reset");

  // an FLR in the first cycle after reset, with the rising rst_n and one
  // cycle later
  for (int delay = 0; delay < 2; delay++) begin
    int taken;
    msl_tb_job jobs[$];
    string what = $sformatf("first cycle after reset, %0d cycles after rst_n rises", delay);
    ep.release_flr = (delay == 0) ? (64'h1 << VICTIM) : ((64'h1 << VICTIM) | 64'h1);
    ep.release_flr_delay = delay;
    reset_dut(8);
    cycles(3);

    // READY is read in the page of a function that is not being reset
    begin
      bit [31:0] value;
      do
      host.read(reg_addr(1, REG_BLOCK_STATUS), value);
      while (!value[0] && cycle - release_cycle < 4000);
      taken = int'(cycle - release_cycle);
      if (taken > 1024 + 16)
        msl_tb_report::error($sformatf("%s: READY rose %0d cycles after reset", what, taken));
    end
    for (int g = 0; g < 64; g++) begin
      if (!ep.flr_pending[g] && ep.flr_done_cycle[g] < release_cycle) continue;
      while (ep.flr_pending[g] && cycle - ep.flr_req_cycle[g] < 6000) cycles(1);
      if (ep.flr_pending[g]) msl_tb_report::error($sformatf("%s: no flr_done[%0d]", what, g));
      else record_flr(g, what);
    end
    host.setup_queue(0, 0, 4, 1, 1, 8);
    host.setup_queue(5, f, 3);
    for (int k = 0; k < 4; k++) begin
      int q = (k % 2) ? 0 : 5;
      jobs.push_back(control_job(q, sb.qs[q].func));
      host.submit(q, jobs[k]);
    end
    host.wait_jobs(jobs, 50_000, what);
    load_slot(1, 64'h1 << VICTIM);
  end

  $display("MEASURE flr_done worst case over the stages: %0d cycles (%s)", worst_flr_latency,
           worst_flr_case);
  if (worst_flr_latency > 2000)
    msl_tb_report::error($sformatf("flr_done took %0d cycles", worst_flr_latency));
  for (int e = 0; e < 4; e++)
    if (!covered[e])
      msl_tb_report::error($sformatf("no FLR with the victim running on engine %0d", e));
  if (sb.nonce_searched > 0)
    msl_tb_report::info(
        $sformatf(
        "%0d signatures matched entropy words away from their fetch order", sb.nonce_searched));
  write_signatures("flr_stages");
  drain();
endtask

// TAMPER AT EVERY STAGE OF A JOB
task t_tamper_stages();
  msl_tb_job jobs[$];
  int f = VICTIM;
  max_cycles = 1_500_000;
  sb.nonce_search = 1;
  start();
  host.setup_queue(0, 0, 4, 1, 1, 8);
  host.setup_queue(5, f, 3);
  host.setup_queue(8, 0, 4, 1, 1, 8);
  host.setup_queue(12, OTHER, 4, 1, 1, 8);
  load_slot(1, (64'h1 << VICTIM) | (64'h1 << OTHER));
  load_slot(2, 64'h1 << OTHER);

  // descriptor read outstanding
  mem.add_slow(sq_base_of(f, 5), sq_base_of(f, 5) + 64'h1000, 700);
  jobs.push_back(tampered(sign_job(5, random_key(), rng.wide256())));
  host.submit(5, jobs[0]);
  wait_until_fetched(jobs[0], "tamper in fetch");
  cycles(50);
  tamper_case(jobs, "descriptor read outstanding");
  mem.slow_rules.delete();

  // staging with operand reads outstanding
  mem.add_slow(buffers_of(f), buffers_of(f) + 64'h4000_0000, 700);
  jobs.delete();
  jobs.push_back(tampered(sign_job(5, random_key(), rng.wide256())));
  host.submit(5, jobs[0]);
  wait_until_staged(jobs[0], "tamper in staging");
  cycles(50);
  tamper_case(jobs, "staging with operand reads outstanding");
  mem.slow_rules.delete();

  // every engine running, every context holding a job, one more waiting
  jobs.delete();
  for (int k = 0; k < 9; k++) begin
    int q = (k % 3 == 0) ? 5 : (k % 3 == 1) ? 8 : 12;
    jobs.push_back(tampered(
                   sign_job(q, random_key(), rng.wide256(), (k == 2) ? 2 : (k == 5) ? 1 : -1)));
    host.submit(q, jobs[k]);
    if (k < 8) wait_until_staged(jobs[k], "tamper with every context busy");
    else wait_until_fetched(jobs[k], "tamper with every context busy");
  end
  cycles(3000);
  begin
    bit engines[4];
    foreach (jobs[i])
    if (jobs[i].stage_id >= 1 && jobs[i].stage_id <= 8) engines[(jobs[i].stage_id-1)/2] = 1;
    for (int e = 0; e < 4; e++)
    if (!engines[e]) msl_tb_report::error($sformatf("tamper: no job on engine %0d", e));
    if (jobs[8].first_stage_cycle >= 0) msl_tb_report::error("tamper: the ninth job was staged");
  end
  tamper_case(jobs, "running on every engine and waiting for a context");

  // KEY_LOAD computing its constants. The slot generations are read first,
  // because reading them takes longer than the load has left. The load may
  // end SUCCESS only if its completion was on the bus before the tamper.
  slot_generations(1, saved_generation);
  start_load(4, 64'h1, 8'h00, "tamper during KEY_LOAD");
  jobs.delete();
  jobs.push_back(load_job);
  tamper_case(jobs, "KEY_LOAD computing its constants", 0, 1);

  // completion write in flight, with a job that needs no engine
  mem.add_slow_write(cq_base_of(f, 5), cq_base_of(f, 5) + 64'h1000, 700);
  jobs.delete();
  jobs.push_back(control_job(5, f));
  host.submit(5, jobs[0]);
  wait_until_cpl_issued(jobs[0], "tamper with a completion write");
  cycles(5);
  tamper_case(jobs, "completion write in flight");
  mem.slow_wr_rules.delete();

  // unloading with write responses outstanding, then a long tamper
  mem.add_slow_write(buffers_of(f), buffers_of(f) + 64'h4000_0000, 700);
  jobs.delete();
  jobs.push_back(tampered(sign_job(5, random_key(), rng.wide256())));
  host.submit(5, jobs[0]);
  wait_until_result(jobs[0], "tamper in unload");
  mem.w_ready_pct = 10;
  cycles(2);
  tamper_case(jobs, "unloading with write responses outstanding", 1);
  mem.w_ready_pct = 100;
  mem.slow_wr_rules.delete();

  if (sb.nonce_searched > 0)
    msl_tb_report::info(
        $sformatf(
        "%0d signatures matched entropy words away from their fetch order", sb.nonce_searched));
  write_signatures("tamper_stages");
  drain();
endtask

// The tamper rule at the ports. Tamper set by the testbench in cycle
// raised_at is first sampled by the design in the next cycle, which the
// memory model numbers raised_at + 1. With AWREADY always high the AW
// handshake is the first AWVALID cycle of the completion.
function void check_tamper_rule(msl_tb_job job, bit [7:0] own[$], longint raised_at,
                                string what);
  msl_tb_burst cpl = null;
  bit kept = 0;
  if (!job.done || job.cpl_aw_cycle < 0) return;
  foreach (mem.log[i])
  if (mem.log[i].is_write && mem.log[i].id == 0 && mem.log[i].accept_cycle == job.cpl_aw_cycle)
    cpl = mem.log[i];
  if (cpl == null) begin
    msl_tb_report::error($sformatf("%s: completion write of %s not in the log", what, job.describe()));
    return;
  end
  foreach (own[k]) if (own[k] == job.status) kept = 1;
  if (mem.aw_ready_pct == 100 && cpl.accept_cycle >= raised_at + 1) begin
    if (job.status != 8'h0E)
      msl_tb_report::error($sformatf(
                           "%s: %s completed %s with its AW %0d cycles after tamper rose",
                           what,
                           job.describe(),
                           status_name(job.status),
                           cpl.accept_cycle - raised_at - 1
                           ));
  end else if (cpl.shown.size() > 0 && cpl.shown[0] <= raised_at && !kept) begin
    msl_tb_report::error($sformatf(
                         "%s: %s completed %s, its W beat was valid before tamper rose",
                         what,
                         job.describe(),
                         status_name(job.status)
                         ));
  end
endfunction

// Raise tamper with the given jobs in flight, check the block while it is
// high, then lower it and check that the block works again. A long case also
// runs an inline-key sign to its end while tamper is high.
task tamper_case(msl_tb_job in_flight[$], string what, bit long_case = 0,
                 bit generations_read = 0);
  msl_tb_job during[$];
  msl_tb_job after[$];
  bit [15:0] generation[32];
  bit [31:0] value;
  bit [7:0] own[$];
  int own_first[$];
  longint raised_at;
  if (generations_read) generation = saved_generation;
  else slot_generations(1, generation);

  // Every job in flight may end TAMPER or with its own status until the
  // rule is applied to its completion write below.
  foreach (in_flight[i]) begin
    own_first.push_back(own.size());
    foreach (in_flight[i].allowed[k]) own.push_back(in_flight[i].allowed[k]);
    if (!in_flight[i].allows(8'h0E)) in_flight[i].allowed.push_back(8'h0E);
  end
  own_first.push_back(own.size());
  ep.tamper = 1;
  raised_at = cycle;
  cycles(2);
  host.expect_reg(reg_addr(0, REG_BLOCK_STATUS), 32'h3, 32'h3, $sformatf("%s: BLOCK_STATUS", what));
  host.wait_jobs(in_flight, 20_000, $sformatf("tamper, %s", what));
  foreach (in_flight[i]) begin
    bit [7:0] mine[$];
    for (int k = own_first[i]; k < own_first[i+1]; k++) mine.push_back(own[k]);
    check_tamper_rule(in_flight[i], mine, raised_at, what);
    if (in_flight[i].status == 8'h0E && !long_case) check_untouched(in_flight[i], what);
  end
  for (int s = 0; s < 32; s++) model.zeroize(s);
  for (int s = 0; s < 32; s++) begin
    bit [15:0] now;
    expect_slot(s, 16'h0, $sformatf("%s: with tamper high", what));
    if (generation[s] == 16'hFFFF) continue;
    slot_generation(s, now);
    if (now == generation[s])
      msl_tb_report::error($sformatf("%s: generation of SLOT_STATUS[%0d] unchanged", what, s));
  end

  // slot jobs and loads end TAMPER at decode, inline keys run as usual
  model.tamper = 1;
  during.push_back(sign_job(12, 0, rng.wide256(), 2));
  begin
    msl_tb_job load = new();
    bit [63:0] in_addr = host.alloc(0, 32);
    load.desc = make_desc(8'h08, 8'h00, 0, 6, 32'(rng.next()), in_addr, 32, 64'h0, 0);
    load.desc.owner_mask = 64'h1;
    load.allowed.push_back(model.decode(load.desc, 0));
    mem.poke_be(in_addr, random_key(), 32);
    during.push_back(load);
  end
  host.submit(12, during[0]);
  host.submit(0, during[1]);
  if (long_case) begin
    during.push_back(sign_job(8, random_key(), rng.wide256()));
    host.submit(8, during[2]);
  end
  host.wait_jobs(during, 200_000, $sformatf("%s: with tamper high", what));
  ep.tamper = 0;
  model.tamper = 0;
  cycles(2);
  host.read(reg_addr(0, REG_BLOCK_STATUS), value);
  if (value[1]) msl_tb_report::error($sformatf("%s: BLOCK_STATUS.TAMPER after tamper fell", what));

  // the block works again
  load_slot(1, (64'h1 << VICTIM) | (64'h1 << OTHER));
  load_slot(2, 64'h1 << OTHER);
  if (long_case) begin
    after.push_back(sign_job(12, 0, rng.wide256(), 2));
    after.push_back(sign_job(5, 0, rng.wide256(), 1));
    after.push_back(sign_job(8, random_key(), rng.wide256()));
    host.submit(12, after[0]);
    host.submit(5, after[1]);
    host.submit(8, after[2]);
  end else begin
    after.push_back(control_job(5, VICTIM));
    after.push_back(control_job(12, OTHER));
    host.submit(5, after[0]);
    host.submit(12, after[1]);
  end
  host.wait_jobs(after, 400_000, $sformatf("%s: after tamper", what));
endtask
