// RESET SET HELPERS
localparam int SLOW_READ = 700;
localparam int SLOW_WRITE = 700;
localparam bit [11:0] BAD_TAIL = 12'd8;  // beyond a ring of reset size

int set_worst_done;
string set_worst_case = "none";
bit saved_consume[64];

function bit [63:0] one(int f);
  return 64'h1 << f;
endfunction

// The completion consumer is held so that the register port is idle when
// an access must go out in a given cycle.
task hold_register_port();
  for (int q = 0; q < 64; q++) begin
    saved_consume[q] = host.consume[q];
    host.consume[q]  = 0;
  end
  while (axil.cur != null || axil.pending.size() > 0) cycles(1);
endtask

task release_register_port();
  for (int q = 0; q < 64; q++)
    if (sb.qs[q].active && !sb.qs[q].flr_frozen) host.consume[q] = saved_consume[q];
endtask

// Queues of the functions in mask may end early from the next cycle, and the
// host stops reading their rings, because a CQ_HEAD write after the reset
// would leave the queue block off its reset value.
function void freeze_functions(bit [63:0] mask);
  for (int q = 0; q < 64; q++) begin
    if (sb.qs[q].active && (mask[0] || mask[sb.qs[q].func])) begin
      sb.qs[q].freeze(cycle + 1);
      host.consume[q]  = 0;
      saved_consume[q] = 0;
    end
  end
endfunction

function void request_set(bit [63:0] mask);
  freeze_functions(mask);
  for (int f = 0; f < 64; f++) if (mask[f]) ep.request_flr(f);
endfunction

// A request made in the last cycle must have arrived while a set was in service.
function void expect_waiting(int f, string what);
  if (!ep.sets.waits(f))
    msl_tb_report::error($sformatf("%s: FLR of function %0d arrived with no set in service", what, f
                         ));
endfunction

task wait_flr_done(bit [63:0] mask, string what, int limit = 4000);
  longint start_wait = cycle;
  while ((ep.flr_pending & mask) != 0 && cycle - start_wait < limit) cycles(1);
  for (int f = 0; f < 64; f++)
    if (mask[f] && ep.flr_pending[f])
      msl_tb_report::error($sformatf("%s: no flr_done[%0d]", what, f));
endtask

// No request of a function after its flr_done, and no write beat of it
// enables a byte once the reset has had 16 cycles to reach the DMA.
function void check_quiet_after(int f, longint request, string what);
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
endfunction

function void note_latency(int f, string what);
  if (ep.flr_latency[f] > set_worst_done) begin
    set_worst_done = ep.flr_latency[f];
    set_worst_case = $sformatf("flr_done[%0d], %s", f, what);
  end
endfunction

// Requests are sent from the next cycle on, the first exactly in first_cycle.
task send_from(msl_tb_axil_req reqs[$], longint first_cycle, string what);
  foreach (reqs[i]) axil.push(reqs[i]);
  while (!reqs[reqs.size()-1].done) cycles(1);
  if (reqs[0].start_cycle != first_cycle)
    msl_tb_report::error(
        $sformatf(
        "%s: first access went out in cycle %0d, not %0d", what, reqs[0].start_cycle, first_cycle));
  foreach (reqs[i])
    if (reqs[i].aborted) msl_tb_report::error($sformatf("%s: access %0d aborted", what, i));
endtask

function void in_order(ref msl_tb_axil_req reqs[$], input msl_tb_axil_req access,
                       input msl_tb_axil_req doorbell, input int round);
  reqs.delete();
  if (round == 0) begin
    reqs.push_back(access);
    reqs.push_back(doorbell);
  end else begin
    reqs.push_back(doorbell);
    reqs.push_back(access);
  end
endfunction

function msl_tb_axil_req read_req(bit [17:0] addr);
  msl_tb_axil_req req = new();
  req.addr = addr;
  return req;
endfunction

function msl_tb_axil_req write_req(bit [17:0] addr, bit [31:0] data);
  msl_tb_axil_req req = new();
  req.is_write = 1;
  req.addr = addr;
  req.data = data;
  return req;
endfunction

// A doorbell for the descriptors already placed in the ring, which the
// scoreboard takes as rung when the write is sent
function msl_tb_axil_req doorbell_req(int q);
  msl_tb_qstate st = sb.qs[q];
  st.tail_acked = host.sq_tail[q];
  foreach (st.jobs[i]) if (st.jobs[i].doorbell_cycle < 0) st.jobs[i].doorbell_cycle = cycle;
  return write_req(qreg_addr(st.func, q, REG_SQ_TAIL), 32'(host.sq_tail[q]));
endfunction

function void check_read(msl_tb_axil_req req, bit [31:0] expected, bit [31:0] mask, string what);
  if ((req.rdata & mask) != (expected & mask))
    msl_tb_report::error(
        $sformatf(
        "%s: %h reads %h, expected %h (mask %h)", what, req.addr, req.rdata, expected, mask));
endfunction

// A doorbell beyond the ring of a queue at its reset values is refused, so
// ERROR and DOORBELL_ERROR show that the write was taken. The rest of the
// queue block must hold its reset values, and the queue is set up again
// afterwards.
localparam bit [31:0] STATUS_BAD_DOORBELL = 32'h000B_0000;  // IDLE, ERROR, DOORBELL_ERROR

task expect_doorbell_taken(int f, int q, string what);
  msl_tb_qstate st = sb.qs[q];
  for (int off = 0; off < 32; off += 4)
    host.expect_reg(qreg_addr(f, q, off), (off == REG_STATUS) ? STATUS_BAD_DOORBELL : 0, '1,
                    $sformatf(
                    "%s: queue %0d offset %0h after a doorbell of %0d", what, q, off, BAD_TAIL));
  foreach (st.jobs[i]) if (!st.jobs[i].done) st.jobs[i].dropped = 1;
  st.active = 0;
endtask

// Control jobs of a queue, each expected to complete
function void add_control(ref msl_tb_job jobs[$], input int q, input int count);
  for (int k = 0; k < count; k++) begin
    msl_tb_job job = control_job(q, sb.qs[q].func);
    jobs.push_back(job);
    host.put_desc(q, job);
  end
endfunction

task submit_control(ref msl_tb_job jobs[$], input int q, input int count);
  add_control(jobs, q, count);
  host.ring(q);
endtask

// A control job of f whose completion write waits for its response
task completion_in_flight(int q, int extra, ref msl_tb_job jobs[$], input string what);
  msl_tb_job job = control_job(q, sb.qs[q].func);
  job.cpl_rule = msl_tb_job::CPL_OPTIONAL;
  mem.add_slow_write(cq_base_of(sb.qs[q].func, q), cq_base_of(sb.qs[q].func, q) + 64'h1000, extra);
  host.submit(q, job);
  wait_until_cpl_issued(job, what);
  jobs.push_back(job);
endtask

// A sign of f whose descriptor read is outstanding
task fetch_in_flight(int q, int extra, ref msl_tb_job jobs[$], input string what);
  msl_tb_job job;
  mem.add_slow(sq_base_of(sb.qs[q].func, q), sq_base_of(sb.qs[q].func, q) + 64'h1000, extra);
  job = victim(sign_job(q, random_key(), rng.wide256()));
  host.submit(q, job);
  wait_until_fetched(job, what);
  jobs.push_back(job);
endtask

// Queues of reset functions leave the scoreboard, so a later completion in
// their rings is an error. An interrupt that was pending at the reset may be
// dropped with it.
function void retire_functions(bit [63:0] mask);
  for (int q = 0; q < 64; q++) begin
    if (!sb.qs[q].active || !(mask[0] || mask[sb.qs[q].func])) continue;
    foreach (sb.qs[q].jobs[i]) if (!sb.qs[q].jobs[i].done) sb.qs[q].jobs[i].dropped = 1;
    sb.qs[q].active = 0;
  end
endfunction

function void clear_slow_memory();
  mem.slow_rules.delete();
  mem.slow_wr_rules.delete();
endfunction

function void set_memory_latency();
  mem.rd_lat_min = 4;
  mem.rd_lat_max = 12;
  mem.wr_lat_min = 2;
  mem.wr_lat_max = 10;
endfunction

// ALL 63 VFS IN ONE SET
function int completion_writes_open(msl_tb_job job);
  bit [63:0] base = cq_base_of(job.func, job.queue);
  return mem.writes_open(base, base + 64'h1000);
endfunction

function int descriptor_reads_open(msl_tb_job job);
  bit [63:0] base = sq_base_of(job.func, job.queue);
  return mem.reads_open(base, base + 64'h1000);
endfunction

function bit has_stage_job(int f);
  return f <= 6 || f == 10 || f == 11 || f == 20;
endfunction

// Queue q is bound to VF q. When the set arrives, VFs 1 and 2 have signs
// staged or running, VFs 5 and 6 unload RSA_PUBLIC results with slow write
// responses, VF 3 stages with slow operand reads and VF 4 waits behind it,
// VFs 10 and 11 have completion writes with slow responses and VF 20 a slow
// descriptor read. The other VFs have jobs rung on queues with a cap of 0.
// The PF has one queue, with an inline-key sign running and a sign on its
// own slot that is fetched just before the set.
task t_flr_all_vfs();
  bit [63:0] vfs = ~64'h1;
  string what = "all 63 VFs in one cycle";
  msl_tb_rsa_key key;
  msl_tb_job pf_jobs[$];
  msl_tb_job running[$], staging[$], queued[$], unloading[$], writing[$], fetching[$], waiting[$];
  msl_tb_job after[$];
  bit [15:0] generation[32];
  longint request;
  num_t result;
  max_cycles = 500_000;
  sb.nonce_search = 1;
  set_memory_latency();
  start();
  key = rsa_key("rsa2048");
  host.setup_queue(0, 0, 4, 1, 1, 8);
  load_slot(1, 64'h1 | one(7) | one(40));
  load_slot(2, 64'h1);
  for (int f = 1; f < 64; f++) host.setup_queue(f, f, 3, 1, 1, has_stage_job(f) ? 4 : 0);

  // rung on queues that never fetch
  for (int f = 1; f < 64; f++) begin
    msl_tb_job job;
    if (has_stage_job(f)) continue;
    job = victim(control_job(f, f));
    waiting.push_back(job);
    host.submit(f, job);
  end

  // engines: the PF sign, two RSA_PUBLIC jobs and a VF sign
  pf_jobs.push_back(sign_job(0, random_key(), rng.wide256()));
  submit_staged(0, pf_jobs[0], what);
  for (int f = 5; f <= 6; f++) begin
    msl_tb_job job = victim(long_job(f, key, result));
    mem.add_slow_write(buffers_of(f), buffers_of(f) + 64'h4000_0000, SLOW_WRITE);
    unloading.push_back(job);
    submit_staged(f, job, what);
  end
  for (int f = 1; f <= 2; f++) begin
    msl_tb_job job = victim(sign_job(f, random_key(), rng.wide256()));
    running.push_back(job);
    submit_staged(f, job, what);
  end

  // The other stages start once both RSA jobs unload and must be in flight
  // before the first write response returns. Jobs are staged one at a time,
  // so VF 4 waits behind the slow operand reads of VF 3, and descriptors are
  // fetched one at a time, so the slow fetch goes last.
  wait_until_result(unloading[1], what);
  mem.add_slow(buffers_of(3), buffers_of(3) + 64'h4000_0000, SLOW_READ);
  for (int f = 3; f <= 4; f++) begin
    msl_tb_job job = victim(sign_job(f, random_key(), rng.wide256()));
    if (f == 3) staging.push_back(job);
    else queued.push_back(job);
    host.submit(f, job);
  end
  pf_jobs.push_back(sign_job(0, 0, rng.wide256(), 2));
  host.submit(0, pf_jobs[1]);
  for (int f = 10; f <= 11; f++) begin
    msl_tb_job job = control_job(f, f);
    job.cpl_rule = msl_tb_job::CPL_OPTIONAL;
    mem.add_slow_write(cq_base_of(f, f), cq_base_of(f, f) + 64'h1000, SLOW_WRITE);
    writing.push_back(job);
    host.submit(f, job);
  end
  wait_until_staged(staging[0], what);
  foreach (writing[i]) wait_until_cpl_issued(writing[i], what);
  fetch_in_flight(20, SLOW_READ, fetching, what);
  cycles(20);

  // every stage is present when the set arrives
  foreach (running[i])
    if (running[i].first_result_cycle >= 0 || mem.reads_open(
            running[i].desc.in_addr, running[i].desc.in_addr + 64'd64
        ) != 0)
      msl_tb_report::error(
          $sformatf("%s: %s not staged in full or already unloading", what, running[i].describe()));
  foreach (unloading[i])
    if (mem.writes_open(unloading[i].desc.out_addr, unloading[i].desc.out_addr + 64'd512) == 0)
      msl_tb_report::error($sformatf(
                           "%s: %s has no result write open", what, unloading[i].describe()));
  foreach (staging[i])
    if (mem.reads_open(staging[i].desc.in_addr, staging[i].desc.in_addr + 64'd64) == 0)
      msl_tb_report::error($sformatf("%s: %s has no operand read open", what, staging[i].describe()
                           ));
  foreach (queued[i])
    if (!queued[i].fetched)
      msl_tb_report::error($sformatf("%s: %s not fetched", what, queued[i].describe()));
  foreach (writing[i])
    if (completion_writes_open(writing[i]) == 0)
      msl_tb_report::error($sformatf(
                           "%s: %s has no completion write open", what, writing[i].describe()));
  foreach (fetching[i])
    if (descriptor_reads_open(fetching[i]) == 0)
      msl_tb_report::error($sformatf(
                           "%s: %s has no descriptor read open", what, fetching[i].describe()));

  // one set of 63 functions
  slot_generations(vfs, generation);
  request_set(vfs);
  request = cycle + 1;
  wait_flr_done(vfs, what);
  cycles(300);
  for (int f = 1; f < 64; f++) begin
    if (ep.flr_pending[f]) continue;
    note_latency(f, what);
    check_quiet_after(f, request, what);
  end
  $display(
      "MEASURE flr_done of 63 VFs reset in one cycle, slow memory behind every unit: worst %0d cycles (%s)",
      set_worst_done, set_worst_case);
  $display("MEASURE longest reset set seen: %0d cycles", ep.sets.longest_set);
  if (set_worst_done > 2000)
    msl_tb_report::error($sformatf("%s: flr_done took %0d cycles", what, set_worst_done));
  clear_slow_memory();
  check_after_reset(vfs, generation, what);
  retire_functions(vfs);
  foreach (staging[i]) check_untouched(staging[i], what);
  foreach (running[i]) check_untouched(running[i], what);
  foreach (queued[i]) check_untouched(queued[i], what);
  foreach (fetching[i]) check_untouched(fetching[i], what);

  // PF jobs complete with their own signatures, on the slot the set kept
  host.wait_jobs(pf_jobs, 200_000, $sformatf("%s: PF jobs", what));
  foreach (pf_jobs[i])
    if (!pf_jobs[i].done || pf_jobs[i].status != 8'h00)
      msl_tb_report::error($sformatf(
                           "%s: PF %s did not complete SUCCESS", what, pf_jobs[i].describe()));
  expect_slot(2, model.slot_status_low(2), $sformatf("%s: PF slot", what));

  // VFs work again
  for (int f = 1; f < 64; f += 31) begin
    host.setup_queue(f, f, 3);
    submit_control(after, f, 3);
  end
  submit_control(after, 0, 3);
  host.wait_jobs(after, 50_000, $sformatf("%s: after the set", what));
  write_signatures("flr_all_vfs");
  drain();
endtask

// STAGGERED FLRS
// Each round resets four VFs. The first set holds a completion write with a
// slow response, the second set a slower one, so every later request
// arrives while a set is in service: b and c while a's set runs, d while the
// set of b and c runs.
task t_flr_stagger();
  int gaps[3] = '{1, 10, 100};
  msl_tb_job pf_jobs[$];
  max_cycles = 200_000;
  set_memory_latency();
  start();
  host.setup_queue(0, 0, 4, 1, 1, 8);
  for (int f = 1; f <= 12; f++) host.setup_queue(f, f, 3);
  load_slot(1, one(2) | one(7));

  foreach (gaps[r]) begin
    int a = 1 + 4 * r;
    int b = a + 1;
    int c = a + 2;
    int d = a + 3;
    bit [63:0] mask = one(a) | one(b) | one(c) | one(d);
    string what = $sformatf("FLRs %0d cycles apart", gaps[r]);
    msl_tb_job jobs[$];
    bit [15:0] generation[32];
    longint request[64];
    pf_jobs.delete();
    submit_control(pf_jobs, 0, 3);
    completion_in_flight(b, 900, jobs, what);
    fetch_in_flight(c, SLOW_READ, jobs, what);
    fetch_in_flight(d, 900, jobs, what);
    completion_in_flight(a, 400, jobs, what);
    slot_generations(mask, generation);

    request_set(one(a));
    request[a] = cycle + 1;
    cycles(gaps[r]);
    request_set(one(b));
    request[b] = cycle + 1;
    cycles(1);
    expect_waiting(b, what);
    cycles(gaps[r] - 1);
    request_set(one(c));
    request[c] = cycle + 1;
    cycles(1);
    expect_waiting(c, what);
    submit_control(pf_jobs, 0, 3);

    // d once a's set has ended, two cycles later than the gap so that it
    // stays clear of the cycle in which the set of b and c forms
    wait_flr_done(one(a), what);
    cycles(gaps[r] + 2);
    request_set(one(d));
    request[d] = cycle + 1;
    cycles(1);
    expect_waiting(d, what);
    wait_flr_done(mask, what);
    cycles(300);
    for (int f = a; f <= d; f++) begin
      if (ep.flr_pending[f]) continue;
      $display("MEASURE flr_done[%0d] after flr_req, %s: %0d cycles", f, what, ep.flr_latency[f]);
      note_latency(f, what);
      check_quiet_after(f, request[f], what);
    end
    clear_slow_memory();
    check_after_reset(mask, generation, what);
    retire_functions(mask);
    foreach (jobs[i]) check_untouched(jobs[i], what);
    host.wait_jobs(pf_jobs, 50_000, $sformatf("%s: PF jobs", what));
  end
  $display("MEASURE flr_done worst case over the staggered FLRs: %0d cycles (%s)", set_worst_done,
           set_worst_case);
  $display("MEASURE longest reset set seen: %0d cycles", ep.sets.longest_set);
  drain();
endtask

// REQUESTS THAT MEET
// VF 1 to 6 have queues 1 to 6, the PF has queues 0 and 8. Slot 1 belongs to
// VF 1 and the PF, slot 2 to VF 2 alone and slot 3 to the PF alone.
task meet_setup(string what);
  msl_tb_job jobs[$];
  host.setup_queue(0, 0, 4, 1, 1, 8);
  host.setup_queue(8, 0, 3, 1, 1, 8);
  for (int f = 1; f <= 6; f++)
    if (!sb.qs[f].active || sb.qs[f].flr_frozen) host.setup_queue(f, f, 3);
  if (model.slot_state[1] == SLOT_EMPTY) load_slot(1, 64'h1 | one(1));
  if (model.slot_state[2] == SLOT_EMPTY) load_slot(2, one(2));
  if (model.slot_state[3] == SLOT_EMPTY) load_slot(3, 64'h1);
endtask

task t_flr_meet();
  msl_tb_job jobs[$];
  msl_tb_job pf_jobs[$];
  bit [15:0] generation[32];
  int pulses_before;
  int taken;
  string what;
  max_cycles = 300_000;
  sb.nonce_search = 1;
  set_memory_latency();
  start();
  meet_setup("setup");

  // a second FLR of a function whose set is in service
  what = "second FLR of a function in service";
  jobs.delete();
  completion_in_flight(1, SLOW_WRITE, jobs, what);
  slot_generations(one(1), generation);
  pulses_before = ep.sets.done_count[1];
  request_set(one(1));
  cycles(20);
  if (!ep.sets.in_service(1))
    msl_tb_report::error($sformatf("%s: function 1 not in service", what));
  request_set(one(1));
  cycles(1);
  expect_waiting(1, what);
  wait_flr_done(one(1), what);
  cycles(2200);
  if (ep.sets.done_count[1] - pulses_before != 2)
    msl_tb_report::error(
        $sformatf("%s: %0d flr_done pulses, expected 2", what, ep.sets.done_count[1] - pulses_before
        ));
  note_latency(1, what);
  clear_slow_memory();
  check_after_reset(one(1), generation, what);
  meet_setup(what);

  // two FLRs of a function that waits
  what = "two FLRs of a waiting function";
  jobs.delete();
  completion_in_flight(4, SLOW_WRITE, jobs, what);
  slot_generations(one(3) | one(4), generation);
  pulses_before = ep.sets.done_count[3];
  request_set(one(4));
  cycles(5);
  request_set(one(3));
  cycles(1);
  expect_waiting(3, what);
  cycles(25);
  request_set(one(3));
  cycles(1);
  expect_waiting(3, what);
  wait_flr_done(one(3) | one(4), what);
  cycles(2200);
  if (ep.sets.done_count[3] - pulses_before != 1)
    msl_tb_report::error(
        $sformatf("%s: %0d flr_done pulses, expected 1", what, ep.sets.done_count[3] - pulses_before
        ));
  note_latency(3, what);
  note_latency(4, what);
  clear_slow_memory();
  check_after_reset(one(3) | one(4), generation, what);
  meet_setup(what);

  // FLR of VF 1 and a falling enable of VF 2 in one cycle
  what = "FLR of one function and a falling enable of another";
  begin
    msl_tb_job held[$];
    msl_tb_job dropped[$];
    longint fall;
    jobs.delete();
    pulses_before = ep.sets.done_count[2];
    dropped.push_back(victim(sign_job(2, 0, rng.wide256(), 2)));
    submit_staged(2, dropped[0], what);
    dropped.push_back(victim(sign_job(1, random_key(), rng.wide256())));
    submit_staged(1, dropped[1], what);
    pf_jobs.delete();
    submit_control(pf_jobs, 0, 3);
    submit_control(pf_jobs, 5, 3);
    cycles(500);
    slot_generations(one(1), generation);
    sb.qs[2].freeze(cycle + 1);
    host.consume[2] = 0;
    request_set(one(1));
    ep.func_enable[2] = 0;
    fall = cycle + 1;
    wait_flr_done(one(1), what);
    note_latency(1, what);

    // VF 2 is not fetched while disabled, and keeps its ring and slot
    submit_control(held, 2, 2);
    cycles(1200);
    if (requests_after(2, fall + 100) != 0)
      msl_tb_report::error($sformatf("%s: AXI request of the disabled function", what));
    foreach (held[i])
    if (held[i].fetched)
      msl_tb_report::error($sformatf("%s: %s fetched while disabled", what, held[i].describe()));
    if (ep.sets.done_count[2] != pulses_before)
      msl_tb_report::error($sformatf("%s: flr_done for a falling enable", what));
    host.expect_reg(qreg_addr(2, 2, REG_SQ_BASE_LO), sq_base_of(2, 2) & 64'hFFFF_FFFF, '1,
                    $sformatf("%s: SQ_BASE_LO of the disabled function", what));
    host.expect_reg(qreg_addr(2, 2, REG_CONFIG), 32'h0000_0303, '1, $sformatf(
                    "%s: CONFIG of the disabled function", what));
    check_after_reset(one(1), generation, what);
    expect_slot(2, model.slot_status_low(2), $sformatf("%s: slot of the disabled function", what));
    check_untouched(dropped[0], what);
    check_untouched(dropped[1], what);
    dropped[0].dropped = 1;
    sb.qs[2].flr_frozen = 0;
    sb.qs[2].frozen_cycle = -1;
    host.consume[2] = 1;
    ep.func_enable[2] = 1;
    host.wait_jobs(held, 50_000, $sformatf("%s: jobs rung while disabled", what));
    host.expect_reg(qreg_addr(2, 2, REG_STATUS), 32'(host.sq_tail[2]) | 32'h0001_0000,
                    32'h0001_0FFF, $sformatf("%s: SQ_HEAD past the dropped job", what));
    host.wait_jobs(pf_jobs, 50_000, $sformatf("%s: other functions", what));
  end
  meet_setup(what);

  // FLR and falling enable of one function in one cycle: the FLR applies
  what = "FLR and falling enable of one function";
  jobs.delete();
  jobs.push_back(victim(sign_job(2, 0, rng.wide256(), 2)));
  submit_staged(2, jobs[0], what);
  slot_generations(one(2), generation);
  request_set(one(2));
  ep.func_enable[2] = 0;
  wait_flr_done(one(2), what);
  note_latency(2, what);
  check_after_reset(one(2), generation, what);
  ep.func_enable[2] = 1;
  meet_setup(what);

  // PF FLR while a set of two VFs is in service
  what = "PF FLR while a VF set is in service";
  jobs.delete();
  pf_jobs.delete();
  completion_in_flight(5, SLOW_WRITE, jobs, what);
  completion_in_flight(6, SLOW_WRITE, jobs, what);
  pf_jobs.push_back(victim(sign_job(8, random_key(), rng.wide256())));
  submit_staged(8, pf_jobs[0], what);
  slot_generations(64'h1, generation);
  request_set(one(5) | one(6));
  cycles(30);
  request_set(64'h1);
  cycles(1);
  expect_waiting(0, what);
  wait_flr_done(64'h1 | one(5) | one(6), what);
  if (ep.flr_done_cycle[0] <= ep.flr_done_cycle[5] || ep.flr_done_cycle[0] <= ep.flr_done_cycle[6])
    msl_tb_report::error($sformatf("%s: flr_done[0] before the VF set ended", what));
  note_latency(0, what);
  note_latency(5, what);
  note_latency(6, what);
  clear_slow_memory();
  check_after_reset(64'h1, generation, what);
  host.expect_reg(reg_addr(0, REG_QUEUE_BIND + 4 * 5), 32'h0004_0100, '1, $sformatf(
                  "%s: QUEUE_BIND", what));
  for (int q = 0; q < 64; q++) sb.qs[q].active = 0;
  meet_setup(what);

  // FLR of VF 1 and the rise of tamper in one cycle
  what = "FLR and tamper in one cycle";
  begin
    msl_tb_job others[$];
    jobs.delete();
    jobs.push_back(victim(sign_job(1, random_key(), rng.wide256())));
    submit_staged(1, jobs[0], what);
    others.push_back(tampered(sign_job(8, random_key(), rng.wide256())));
    submit_staged(8, others[0], what);
    others.push_back(tampered(sign_job(3, random_key(), rng.wide256())));
    submit_staged(3, others[1], what);
    mem.add_slow(buffers_of(1), buffers_of(1) + 64'h4000_0000, SLOW_READ);
    jobs.push_back(victim(sign_job(1, random_key(), rng.wide256())));
    host.submit(1, jobs[1]);
    wait_until_staged(jobs[1], what);
    cycles(20);
    request_set(one(1));
    ep.tamper = 1;
    wait_flr_done(one(1), what);
    note_latency(1, what);
    host.wait_jobs(others, 20_000, what);
    for (int s = 0; s < 32; s++) model.zeroize(s);
    for (int s = 0; s < 32; s++) expect_slot(s, 16'h0, $sformatf("%s: with tamper high", what));
    wait_key_idle(taken);
    clear_slow_memory();
    ep.tamper = 0;
    cycles(2);
    for (int q = 0; q < 64; q++) begin
      if (!sb.qs[q].active || sb.qs[q].func != 1) continue;
      foreach (sb.qs[q].jobs[i]) if (!sb.qs[q].jobs[i].done) sb.qs[q].jobs[i].dropped = 1;
      for (int off = 0; off < 32; off += 4)
      host.expect_reg(qreg_addr(1, q, off), (off == REG_STATUS) ? 32'h0001_0000 : 0, '1, $sformatf(
                      "%s: queue %0d offset %0h", what, q, off));
    end
    foreach (jobs[i]) check_untouched(jobs[i], what);
  end
  meet_setup(what);
  jobs.delete();
  submit_control(jobs, 1, 2);
  submit_control(jobs, 2, 2);
  submit_control(jobs, 0, 2);
  host.wait_jobs(jobs, 50_000, "after the meeting requests");

  $display("MEASURE flr_done worst case over the meeting requests: %0d cycles (%s)",
           set_worst_done, set_worst_case);
  $display("MEASURE longest reset set seen: %0d cycles", ep.sets.longest_set);
  write_signatures("flr_meet");
  drain();
endtask

// EACH RESET ALONE
// Every kind of reset is applied alone while the PF and VF 9 run control
// jobs, and a register access and a doorbell go out in the first cycle after
// it ends. Round 0 sends the access first, round 1 the doorbell.
localparam int ALONE_VF = 3;
localparam int ALONE_VF_QUEUE = 4;  // second queue of ALONE_VF, behind no sign
localparam int ALONE_OTHER = 9;

task alone_traffic(ref msl_tb_job jobs[$]);
  submit_control(jobs, 0, 3);
  submit_control(jobs, ALONE_OTHER, 3);
endtask

task alone_setup();
  host.setup_queue(0, 0, 4, 1, 1, 8);
  host.setup_queue(ALONE_OTHER, ALONE_OTHER, 3);
  host.setup_queue(ALONE_VF, ALONE_VF, 3);
  host.setup_queue(ALONE_VF_QUEUE, ALONE_VF, 3);
endtask

task t_reset_alone();
  max_cycles = 400_000;
  sb.nonce_search = 1;
  set_memory_latency();
  start();
  alone_setup();
  for (int round = 0; round < 2; round++) begin
    msl_tb_job traffic[$];
    msl_tb_job jobs[$];
    msl_tb_axil_req reqs[$];
    msl_tb_axil_req access, doorbell;
    bit [15:0] generation[32];
    bit [31:0] value;
    string what;
    int f = ALONE_VF;
    int taken;

    // FLR of a VF with a sign running and a completion write in flight
    what = $sformatf("FLR alone, round %0d", round);
    traffic.delete();
    jobs.delete();
    alone_traffic(traffic);
    jobs.push_back(victim(sign_job(f, random_key(), rng.wide256())));
    submit_staged(f, jobs[0], what);
    completion_in_flight(ALONE_VF_QUEUE, SLOW_WRITE, jobs, what);
    slot_generations(one(f), generation);
    request_set(one(f));
    cycles(2);
    host.write(qreg_addr(f, f, REG_SQ_BASE_LO), 32'h0000_1000);
    host.expect_reg(reg_addr(f, REG_BLOCK_ID), 0, '1, $sformatf("%s: page in reset", what));
    if (!ep.flr_pending[f])
      msl_tb_report::error($sformatf("%s: reset ended before the page was read", what));
    hold_register_port();
    wait_flr_done(one(f), what);
    access   = read_req(qreg_addr(f, f, REG_STATUS));
    doorbell = write_req(qreg_addr(f, f, REG_SQ_TAIL), 32'(BAD_TAIL));
    in_order(reqs, access, doorbell, round);
    send_from(reqs, ep.flr_done_cycle[f] + 1, what);
    check_read(access, (round == 0) ? 32'h0001_0000 : STATUS_BAD_DOORBELL, '1, $sformatf(
               "%s: STATUS in the first cycle after flr_done", what));
    release_register_port();
    note_latency(f, what);
    expect_doorbell_taken(f, f, what);
    host.expect_reg(qreg_addr(f, f, REG_SQ_BASE_LO), 0, '1, $sformatf(
                    "%s: SQ_BASE_LO written during the reset", what));
    clear_slow_memory();
    check_after_reset(one(f), generation, what);
    host.setup_queue(f, f, 3);
    host.setup_queue(ALONE_VF_QUEUE, f, 3);
    submit_control(traffic, f, 2);
    host.wait_jobs(traffic, 50_000, what);

    // falling enable, raised again after more than a set
    what = $sformatf("falling func_enable alone, round %0d", round);
    traffic.delete();
    jobs.delete();
    alone_traffic(traffic);
    jobs.push_back(victim(sign_job(f, random_key(), rng.wide256())));
    submit_staged(f, jobs[0], what);
    cycles(200);
    sb.qs[f].freeze(cycle + 1);
    host.consume[f]   = 0;
    ep.func_enable[f] = 0;
    cycles(1200);
    check_untouched(jobs[0], what);
    jobs[0].dropped = 1;
    sb.qs[f].flr_frozen = 0;
    sb.qs[f].frozen_cycle = -1;
    hold_register_port();
    saved_consume[f] = 1;
    jobs.delete();
    add_control(jobs, f, 2);
    ep.func_enable[f] = 1;
    cycles(1);
    access   = read_req(reg_addr(f, REG_BLOCK_STATUS));
    doorbell = doorbell_req(f);
    in_order(reqs, access, doorbell, round);
    send_from(reqs, cycle + 1, what);
    check_read(access, 32'h5, 32'h7, $sformatf(
               "%s: BLOCK_STATUS in the first cycle after the rise", what));
    release_register_port();
    host.wait_jobs(jobs, 50_000, $sformatf("%s: jobs rung in the first cycle", what));
    host.wait_jobs(traffic, 50_000, what);

    // PF FLR
    what = $sformatf("PF FLR alone, round %0d", round);
    traffic.delete();
    jobs.delete();
    host.write(reg_addr(0, REG_FUNC_CAP + 4 * 5), 32'd3);
    alone_traffic(traffic);
    foreach (traffic[i]) traffic[i].cpl_rule = msl_tb_job::CPL_OPTIONAL;
    jobs.push_back(victim(sign_job(0, random_key(), rng.wide256())));
    submit_staged(0, jobs[0], what);
    completion_in_flight(ALONE_OTHER, SLOW_WRITE, jobs, what);
    slot_generations(64'h1, generation);
    request_set(64'h1);
    hold_register_port();
    wait_flr_done(64'h1, what);
    access   = read_req(reg_addr(0, REG_FUNC_CAP + 4 * 5));
    doorbell = write_req(qreg_addr(0, 0, REG_SQ_TAIL), 32'(BAD_TAIL));
    in_order(reqs, access, doorbell, round);
    send_from(reqs, ep.flr_done_cycle[0] + 1, what);
    check_read(access, 32'd16, '1, $sformatf("%s: FUNC_CAP in the first cycle after flr_done", what
               ));
    release_register_port();
    note_latency(0, what);
    expect_doorbell_taken(0, 0, what);
    clear_slow_memory();
    check_after_reset(64'h1, generation, what);
    for (int q = 0; q < 64; q++) sb.qs[q].active = 0;
    alone_setup();

    // tamper
    what = $sformatf("tamper alone, round %0d", round);
    traffic.delete();
    jobs.delete();
    alone_traffic(traffic);
    foreach (traffic[i]) if (!traffic[i].allows(8'h0E)) traffic[i].allowed.push_back(8'h0E);
    jobs.push_back(tampered(sign_job(ALONE_OTHER, random_key(), rng.wide256())));
    submit_staged(ALONE_OTHER, jobs[0], what);
    cycles(100);
    ep.tamper = 1;
    host.wait_jobs(jobs, 20_000, what);
    host.wait_jobs(traffic, 20_000, what);
    for (int s = 0; s < 32; s++) model.zeroize(s);
    // A KEY_LOAD must not meet the zeroization that tamper started.
    wait_key_idle(taken);
    hold_register_port();
    begin
      msl_tb_job load = new();
      bit [63:0] in_addr = host.alloc(0, 32);
      bit [255:0] d = random_key();
      load.desc = make_desc(8'h08, 8'h00, 0, 5, 32'(rng.next()), in_addr, 32, 64'h0, 0);
      load.desc.owner_mask = 64'h1;
      load.allowed.push_back(8'h00);
      mem.poke_be(in_addr, d, 32);
      sb.add_secret(d);
      host.put_desc(0, load);
      jobs.delete();
      jobs.push_back(load);
      ep.tamper = 0;
      cycles(1);
      access   = read_req(reg_addr(0, REG_BLOCK_STATUS));
      doorbell = doorbell_req(0);
      in_order(reqs, access, doorbell, round);
      send_from(reqs, cycle + 1, what);
      check_read(access, 32'h1, 32'h3, $sformatf(
                 "%s: BLOCK_STATUS in the first cycle after tamper fell", what));
      release_register_port();
      host.wait_jobs(jobs, 200_000, $sformatf("%s: KEY_LOAD rung in the first cycle", what));
      model.load_reserved(5, 64'h1);
      model.load_done(5, d, load.status == 8'h00);
      expect_slot(5, model.slot_status_low(5), what);
    end

    // rst_n
    what = $sformatf("rst_n alone, round %0d", round);
    traffic.delete();
    alone_traffic(traffic);
    foreach (traffic[i]) traffic[i].cpl_rule = msl_tb_job::CPL_OPTIONAL;
    jobs.delete();
    jobs.push_back(sign_job(ALONE_OTHER, random_key(), rng.wide256()));
    jobs[0].cpl_rule = msl_tb_job::CPL_OPTIONAL;
    submit_staged(ALONE_OTHER, jobs[0], what);
    cycles(int'(rng.range(5, 200)));
    access   = read_req(reg_addr(ALONE_OTHER, REG_BLOCK_ID));
    doorbell = write_req(qreg_addr(0, ALONE_VF, REG_SQ_TAIL), 32'(BAD_TAIL));
    in_order(reqs, access, doorbell, round);
    reset_dut(int'(rng.range(1, 12)), reqs);
    while (!reqs[1].done) cycles(1);
    if (reqs[0].accept_cycle != release_cycle + 2)
      msl_tb_report::error($sformatf(
                           "%s: first access accepted %0d cycles late",
                           what,
                           reqs[0].accept_cycle - release_cycle - 2
                           ));
    foreach (reqs[i])
    if (reqs[i].aborted) msl_tb_report::error($sformatf("%s: access %0d aborted", what, i));
    check_read(access, BLOCK_ID_VALUE, '1, $sformatf("%s: BLOCK_ID in the first cycle", what));
    wait_ready(taken);
    if (taken > 1024 + 16)
      msl_tb_report::error($sformatf("%s: READY rose %0d cycles after reset", what, taken));
    expect_doorbell_taken(0, ALONE_VF, what);
    alone_setup();
  end
  write_signatures("reset_alone");
  drain();
endtask
