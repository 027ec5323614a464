// MORE REQUESTS THAT MEET
// Most of these tests fix the memory latencies, so the cycles of a job
// repeat from round to round and a request can be aimed at a given cycle of
// it. Where the event is not seen at the ports, a calibration round finds it.
function void set_fixed_latency();
  mem.rd_lat_min = 4;
  mem.rd_lat_max = 4;
  mem.wr_lat_min = 6;
  mem.wr_lat_max = 6;
endfunction

function msl_tb_burst descriptor_read(msl_tb_job job);
  return logged_burst(0, 4'd0, job.fetch_cycle);
endfunction

function msl_tb_burst completion_write(msl_tb_job job);
  if (job.cpl_aw_cycle < 0) return null;
  return logged_burst(1, 4'd0, job.cpl_aw_cycle);
endfunction

task wait_access_done(msl_tb_axil_req req);
  while (!req.done) cycles(1);
  if (req.aborted) msl_tb_report::error($sformatf("access to %h aborted", req.addr));
endtask

// DOORBELL AND FETCH DECISION IN ONE CYCLE
// The queue has a cap of 1, so the fetch of its second job is decided when
// the first retires. The doorbell of a third job is aimed at that decision
// and swept over DOORBELL_SWEEP cycles on either side. The third job must be
// fetched by the fetch that follows, as soon as the second retires or the
// doorbell is seen.
localparam int DOORBELL_QUEUE = 3;
localparam int DOORBELL_SWEEP = 5;

typedef struct {
  longint first_response;  // doorbell of the first two jobs
  longint response;  // doorbell of the third job
  longint fetch[3];  // descriptor AR first valid
  longint retire[3];  // completion write response
} doorbell_times_t;

// Two jobs rung with one doorbell. With third set, a third job is rung by a
// doorbell answered aim_after cycles after the first one.
task doorbell_round(bit third, longint aim_after, ref doorbell_times_t times, output bit aimed);
  msl_tb_job jobs[$];
  msl_tb_axil_req first;
  aimed = 1;
  hold_register_port();
  for (int k = 0; k < 2; k++) begin
    jobs.push_back(undefined_job(DOORBELL_QUEUE));
    host.put_desc(DOORBELL_QUEUE, jobs[k]);
  end
  first = doorbell_req(DOORBELL_QUEUE);
  axil.push(first);
  wait_access_done(first);
  times.first_response = first.resp_cycle;
  times.response = first.resp_cycle;

  if (third) begin
    msl_tb_axil_req reqs[$];
    longint aim = first.resp_cycle + aim_after;
    longint start = aim - (first.resp_cycle - first.start_cycle);
    jobs.push_back(undefined_job(DOORBELL_QUEUE));
    host.put_desc(DOORBELL_QUEUE, jobs[2]);
    if (start <= cycle + 1) begin
      aimed = 0;
      start = cycle + 2;
    end
    while (cycle < start - 1) cycles(1);
    reqs.push_back(doorbell_req(DOORBELL_QUEUE));
    send_from(reqs, start, "doorbell aimed at a fetch decision");
    times.response = reqs[0].resp_cycle;
    if (reqs[0].resp_cycle != aim) aimed = 0;
  end

  host.wait_jobs(jobs, 20_000, "doorbell and fetch decision");
  for (int k = 0; k < 3; k++) begin
    msl_tb_burst fetch = (k < jobs.size()) ? descriptor_read(jobs[k]) : null;
    msl_tb_burst cpl = (k < jobs.size()) ? completion_write(jobs[k]) : null;
    times.fetch[k]  = (fetch == null) ? -1 : fetch.shown_cycle;
    times.retire[k] = (cpl == null) ? -1 : cpl.done_cycle;
  end
  release_register_port();
  cycles(60);
endtask

task t_meet_doorbell_fetch();
  doorbell_times_t times;
  longint to_fetch, retire_to_fetch, second_at;
  bit aimed;
  int latest = -1000;
  max_cycles = 100_000;
  set_fixed_latency();
  start();
  host.setup_queue(DOORBELL_QUEUE, 0, 4, 1, 1, 1);

  // calibration: the doorbell to the first fetch, the retire of the first job
  // to the fetch of the second
  doorbell_round(0, 0, times, aimed);
  if (times.fetch[0] < 0 || times.fetch[1] < 0 || times.retire[0] < 0)
    msl_tb_report::error("calibration: a descriptor read or completion write is not in the log");
  to_fetch = times.fetch[0] - times.response;
  retire_to_fetch = times.fetch[1] - times.retire[0];
  second_at = times.fetch[1] - times.response;
  msl_tb_report::info($sformatf(
                      "doorbell to fetch %0d cycles, retire to the next fetch %0d, doorbell to the second fetch %0d",
                      to_fetch,
                      retire_to_fetch,
                      second_at
                      ));

  // A doorbell is seen in the cycle after its response, and the second
  // fetch is taken as decided to_fetch - 1 cycles before its AR.
  for (int offset = -DOORBELL_SWEEP; offset <= DOORBELL_SWEEP; offset++) begin
    string  what = $sformatf("doorbell seen %0d cycles from the second fetch decision", offset);
    longint bound;
    doorbell_round(1, second_at - to_fetch + longint'(offset), times, aimed);
    if (!aimed)
      msl_tb_report::error($sformatf("%s: the doorbell could not be sent in its cycle", what));
    if (times.fetch[1] - times.first_response != second_at)
      msl_tb_report::info($sformatf(
                          "%s: second fetch %0d cycles after its doorbell, calibrated %0d",
                          what,
                          times.fetch[1] - times.first_response,
                          second_at
                          ));
    if (times.fetch[2] < 0 || times.retire[1] < 0) begin
      msl_tb_report::error($sformatf("%s: the third job was not fetched", what));
      continue;
    end
    bound = times.retire[1] + retire_to_fetch;
    if (times.response + to_fetch > bound) bound = times.response + to_fetch;
    msl_tb_report::info($sformatf(
                        "%s: third fetch in cycle %0d, %0d cycles from the later of the second retire plus %0d and the doorbell plus %0d",
                        what,
                        times.fetch[2],
                        times.fetch[2] - bound,
                        retire_to_fetch,
                        to_fetch
                        ));
    if (times.fetch[2] > bound)
      msl_tb_report::error($sformatf(
                           "%s: third job fetched in cycle %0d, due by cycle %0d (second job retired in %0d, doorbell answered in %0d)",
                           what,
                           times.fetch[2],
                           bound,
                           times.retire[1],
                           times.response
                           ));
    if (int'(times.fetch[2] - bound) > latest) latest = int'(times.fetch[2] - bound);
  end
  $display(
      "MEASURE doorbell met by a fetch decision: third fetch at most %0d cycles after its bound over %0d offsets",
      latest, 2 * DOORBELL_SWEEP + 1);
  drain();
endtask

// FLR AND A BEGUN COMPLETION WRITE
// Two jobs of CPL_VF are rung with one doorbell, and their completion writes
// go out one after the other. The FLR of CPL_VF is sampled CPL_FIRST to
// CPL_LAST cycles after the first completion's AW is first valid, a cycle
// found by a calibration round. Its W beat follows the AW by a few cycles, so
// the beat comes before, in or after the first cycle of the set. Every other
// round raises tamper in the cycle of the FLR, with a sign of the PF staged.
// A completion whose AW was valid by the FLR's cycle is finished, with its
// data if its beat is first valid by the first cycle of the set and with
// WSTRB 0 after it, and flr_done waits for its response. No interrupt
// follows, and the second completion is never written.
localparam int CPL_VF = 1;
localparam int CPL_PF_QUEUE = 8;
localparam int CPL_FIRST = -4;
localparam int CPL_LAST = 9;

// The doorbell's write response, then the FLR in a given cycle after it
task flr_cpl_round(bit with_tamper, longint flr_after, output longint response,
                   output longint sampled, output bit aimed);
  msl_tb_axil_req doorbell;
  aimed = 1;
  hold_register_port();
  doorbell = doorbell_req(CPL_VF);
  axil.push(doorbell);
  wait_access_done(doorbell);
  response = doorbell.resp_cycle;
  if (flr_after < 0) return;
  if (cycle >= response + flr_after - 1) aimed = 0;
  while (cycle < response + flr_after - 1) cycles(1);
  request_set(one(CPL_VF));
  sampled = ep.flr_req_cycle[CPL_VF];
  if (with_tamper) begin
    ep.tamper = 1;
    model.tamper = 1;
  end
endtask

task t_meet_flr_cpl();
  msl_tb_job jobs[$];
  longint response, sampled, aw_after;
  bit aimed;
  int with_data = 0;
  int zeroed = 0;
  int withdrawn = 0;
  max_cycles = 400_000;
  set_fixed_latency();
  sb.nonce_search = 1;
  start();
  host.setup_queue(CPL_PF_QUEUE, 0, 3, 1, 1, 8);
  host.setup_queue(CPL_VF, CPL_VF, 3);

  // calibration: the doorbell's response to the first completion's AW
  add_control(jobs, CPL_VF, 2);
  flr_cpl_round(0, -1, response, sampled, aimed);
  host.wait_jobs(jobs, 20_000, "calibration");
  release_register_port();
  if (completion_write(jobs[0]) == null) begin
    msl_tb_report::error("calibration: no completion write in the log");
    aw_after = 40;
  end else begin
    aw_after = completion_write(jobs[0]).shown_cycle - response;
  end
  msl_tb_report::info($sformatf(
                      "calibration: completion AW valid %0d cycles after the doorbell", aw_after));
  cycles(100);

  for (int round = 0; round < 2 * (CPL_LAST - CPL_FIRST + 1); round++) begin
    int offset = CPL_FIRST + round / 2;
    bit with_tamper = (round % 2) == 1;
    string what = $sformatf(
        "FLR %0d cycles after the completion AW%s",
        offset,
        with_tamper ? ", tamper in its cycle" : ""
    );
    msl_tb_job begun, other;
    msl_tb_job pf_jobs[$], after[$];
    msl_tb_burst write, again;
    bit [7:0] own[$];
    bit [15:0] generation[32];
    longint start_cycle, set_first;
    int irqs_before;

    host.setup_queue(CPL_VF, CPL_VF, 3);
    if (with_tamper) begin
      other = tampered(sign_job(CPL_PF_QUEUE, random_key(), rng.wide256()));
      submit_staged(CPL_PF_QUEUE, other, what);
      pf_jobs.push_back(other);
      cycles(20);
    end
    irqs_before = sb.qs[CPL_VF].irqs;
    slot_generations(one(CPL_VF), generation);
    start_cycle = cycle;

    // the first job's completion may be begun, the second never is
    jobs.delete();
    add_control(jobs, CPL_VF, 2);
    begun = jobs[0];
    foreach (begun.allowed[k]) own.push_back(begun.allowed[k]);
    begun.cpl_rule = msl_tb_job::CPL_OPTIONAL;
    if (with_tamper) begun.allowed.push_back(8'h0E);
    void'(victim(jobs[1]));
    flr_cpl_round(with_tamper, aw_after + longint'(offset), response, sampled, aimed);
    if (!aimed) msl_tb_report::error($sformatf("%s: the FLR could not be sent in its cycle", what));
    set_first = sampled + 1;
    wait_flr_done(one(CPL_VF), what);
    release_register_port();
    note_latency(CPL_VF, what);
    cycles(300);

    // the first completion write, begun or withdrawn
    write = completion_after(CPL_VF, CPL_VF, start_cycle);
    if (write == null) begin
      withdrawn++;
      msl_tb_report::info($sformatf("%s: FLR sampled %0d, completion not written", what, sampled));
      if (response + aw_after <= sampled)
        msl_tb_report::error($sformatf(
                             "%s: no completion write, though its AW was due in cycle %0d, by the FLR's cycle %0d",
                             what,
                             response + aw_after,
                             sampled
                             ));
    end else if (write.done_cycle == 0 || write.shown.size() == 0) begin
      msl_tb_report::error($sformatf("%s: the begun completion write was not finished", what));
    end else begin
      bit carries = (write.strb[0] == 16'hFFFF);
      msl_tb_report::info($sformatf(
                          "%s: FLR sampled %0d, AW valid %0d, W valid %0d WSTRB %h, response %0d, flr_done %0d",
                          what,
                          sampled,
                          write.shown_cycle,
                          write.shown[0],
                          write.strb[0],
                          write.done_cycle,
                          ep.flr_done_cycle[CPL_VF]
                          ));
      if (write.shown[0] <= set_first && !carries)
        msl_tb_report::error($sformatf(
                             "%s: W beat first valid in cycle %0d, by the first cycle %0d of the set, went out with WSTRB %h",
                             what,
                             write.shown[0],
                             set_first,
                             write.strb[0]
                             ));
      if (write.shown[0] > set_first && write.strb[0] != 16'h0)
        msl_tb_report::error($sformatf(
                             "%s: W beat first valid in cycle %0d, after the first cycle %0d of the set, went out with WSTRB %h",
                             what,
                             write.shown[0],
                             set_first,
                             write.strb[0]
                             ));
      if (carries) with_data++;
      else zeroed++;
      if (ep.flr_done_cycle[CPL_VF] >= 0 && write.done_cycle > ep.flr_done_cycle[CPL_VF])
        msl_tb_report::error($sformatf(
                             "%s: flr_done in cycle %0d before the write response in cycle %0d",
                             what,
                             ep.flr_done_cycle[CPL_VF],
                             write.done_cycle
                             ));

      // the tamper rule, with tamper first sampled in the FLR's cycle
      if (with_tamper && carries && begun.done) begin
        bit kept = 0;
        foreach (own[k]) if (own[k] == begun.status) kept = 1;
        if (write.shown_cycle >= sampled && begun.status != 8'h0E)
          msl_tb_report::error($sformatf(
                               "%s: completion with its AW first valid after the tamper says %s",
                               what,
                               status_name(
                                   begun.status
                               )
                               ));
        if (write.shown[0] < sampled && !kept)
          msl_tb_report::error($sformatf(
                               "%s: completion with its W beat valid before the tamper says %s",
                               what,
                               status_name(
                                   begun.status
                               )
                               ));
      end
      if (write.done_cycle >= sampled && sb.qs[CPL_VF].irqs != irqs_before)
        msl_tb_report::error($sformatf(
                             "%s: %0d interrupts of queue %0d for the completion finished over the FLR",
                             what,
                             sb.qs[CPL_VF].irqs - irqs_before,
                             CPL_VF
                             ));
      again = completion_after(CPL_VF, CPL_VF, write.shown_cycle);
      if (again != null)
        msl_tb_report::error(
            $sformatf(
            "%s: a second completion write of VF %0d in cycle %0d", what, CPL_VF, again.shown_cycle
            ));
    end
    check_quiet_after(CPL_VF, sampled, what);

    // tamper falls once the PF's sign has ended
    if (with_tamper) begin
      int taken;
      host.wait_jobs(pf_jobs, 20_000, $sformatf("%s: PF sign", what));
      for (int s = 0; s < 32; s++) model.zeroize(s);
      wait_key_idle(taken);
      ep.tamper = 0;
      model.tamper = 0;
      cycles(2);
    end
    check_after_reset(one(CPL_VF), generation, what);

    // the PF is served as usual
    submit_control(after, CPL_PF_QUEUE, 1);
    host.wait_jobs(after, 20_000, $sformatf("%s: PF job after the set", what));
  end
  $display(
      "MEASURE completion met by an FLR over %0d rounds: %0d written with data, %0d with WSTRB 0, %0d withdrawn",
      2 * (CPL_LAST - CPL_FIRST + 1), with_data, zeroed, withdrawn);
  if (with_data == 0 || zeroed == 0)
    msl_tb_report::error(
        "the offsets did not put the W beat on both sides of the set's first cycle");
  drain();
endtask

// TAMPER AND A DESCRIPTOR READ ERROR
// The descriptor read of a job on TAMPER_DESC_QUEUE is answered with SLVERR
// or DECERR by turns, and tamper rises n cycles after the doorbell's write
// response (n = 0 raises it before the doorbell is sent). Every n from the
// rise before the doorbell to three rises after the completion's W beat is
// run, and every completion says DESC_ERROR.
localparam int TAMPER_DESC_QUEUE = 2;

task t_meet_tamper_desc_error();
  int past_end = 0;
  int in_flight = 0;
  max_cycles = 200_000;
  set_fixed_latency();
  start();
  host.setup_queue(TAMPER_DESC_QUEUE, 0, 3);
  for (int n = 0; past_end < 3 && n < 200; n++) begin
    string what = $sformatf("descriptor read error, tamper %0d cycles after the doorbell", n);
    msl_tb_qstate st = sb.qs[TAMPER_DESC_QUEUE];
    bit [63:0] slot_addr = st.sq_base + 64'(64 * host.sq_tail[TAMPER_DESC_QUEUE]);
    msl_tb_job job = undefined_job(TAMPER_DESC_QUEUE);
    msl_tb_job jobs[$];
    msl_tb_axil_req doorbell;
    msl_tb_burst fetch, cpl;
    longint rise, response;
    int taken;
    job.allowed.delete();
    job.allowed.push_back(8'h08);
    mem.add_error(slot_addr, slot_addr + 64, (n % 2 == 0) ? 2'b10 : 2'b11, 1, 0, 1);
    host.put_desc(TAMPER_DESC_QUEUE, job);
    wait_register_port_idle();
    if (n == 0) begin
      ep.tamper = 1;
      rise = cycle + 1;
      cycles(1);
    end
    doorbell = doorbell_req(TAMPER_DESC_QUEUE);
    axil.push(doorbell);
    while (!(axil.cur == doorbell && axil.b_fire) && !doorbell.done) cycles(1);
    response = cycle;
    if (n > 0) begin
      cycles(n - 1);
      ep.tamper = 1;
      rise = cycle + 1;
    end
    cycles(TAMPER_HOLD);
    jobs.push_back(job);
    host.wait_jobs(jobs, 20_000, what);
    wait_key_idle(taken);
    ep.tamper = 0;
    cycles(20);
    if (!job.done) continue;
    fetch = descriptor_read(job);
    cpl   = completion_write(job);
    if (fetch == null || cpl == null || cpl.shown.size() == 0) begin
      msl_tb_report::error($sformatf("%s: descriptor read or completion write not in the log", what
                           ));
      continue;
    end
    msl_tb_report::info($sformatf(
                        "%s: %s, doorbell answered %0d, descriptor read valid %0d, tamper sampled %0d, completion AW and W valid %0d and %0d",
                        what,
                        status_name(
                            job.status
                        ),
                        response,
                        fetch.shown_cycle,
                        rise,
                        cpl.shown_cycle,
                        cpl.shown[0]
                        ));
    if (fetch.shown_cycle <= rise && cpl.shown_cycle >= rise) in_flight++;
    if (rise > cpl.shown[0]) past_end++;
  end
  $display(
      "MEASURE DESC_ERROR with tamper: %0d rises between the descriptor read and the completion AW",
      in_flight);
  if (in_flight == 0) msl_tb_report::error("no tamper rise came while the job was in flight");
  drain();
endtask

// CONFIGURATION WRITES TO A BUSY QUEUE
// Each base register, the ring size and the binding of BUSY_QUEUE are
// written with their own value and with another, first while the queue is
// enabled and IDLE, then while it is disabled with three jobs in flight whose
// completion writes wait at a held AW channel. Every write is ignored, and
// CFG_IGNORED is set exactly when the value differs. IRQ_ENABLE, WEIGHT and
// QUEUE_CAP still take effect. A doorbell rung while disabled is not
// fetched. The AW channel is then released, the three jobs complete in their
// ring, and IDLE is polled. It must not read 1 before the last completion's W
// beat has been taken.
localparam int BUSY_QUEUE = 6;
localparam int BUSY_FUNC = 4;
localparam int BUSY_JOBS = 3;

task busy_write(bit [17:0] addr, bit [31:0] data, bit [31:0] kept, bit differs, string what);
  bit [31:0] status;
  host.write(addr, data);
  host.expect_reg(addr, kept, '1, $sformatf("%s: register after the write", what));
  read_status(BUSY_QUEUE, status);
  if (status[ST_CFG_IGNORED] != differs)
    msl_tb_report::error($sformatf(
                         "%s: CFG_IGNORED %0d, the value %s",
                         what,
                         status[ST_CFG_IGNORED],
                         differs ? "differs" : "is the current one"
                         ));
  if (status[ST_CFG_IGNORED])
    host.write(qreg_addr(BUSY_FUNC, BUSY_QUEUE, REG_STATUS), 32'h1 << ST_CFG_IGNORED);
endtask

task busy_writes(bit [31:0] config_now, string state);
  bit [63:0] sq = sq_base_of(BUSY_FUNC, BUSY_QUEUE);
  bit [63:0] cq = cq_base_of(BUSY_FUNC, BUSY_QUEUE);
  bit [31:0] binding = 32'(BUSY_FUNC) | (32'h1 << 8) | (32'h4 << 16);
  bit [17:0] config_addr = qreg_addr(BUSY_FUNC, BUSY_QUEUE, REG_CONFIG);
  bit [17:0] bind_addr = reg_addr(0, REG_QUEUE_BIND + 4 * BUSY_QUEUE);
  int offsets[4] = '{REG_SQ_BASE_LO, REG_SQ_BASE_HI, REG_CQ_BASE_LO, REG_CQ_BASE_HI};
  bit [31:0] values[4] = '{sq[31:0], sq[63:32], cq[31:0], cq[63:32]};
  foreach (offsets[i]) begin
    bit [17:0] addr = qreg_addr(BUSY_FUNC, BUSY_QUEUE, offsets[i]);
    busy_write(addr, values[i], values[i], 0, $sformatf(
               "%s, base offset %0h with its value", state, offsets[i]));
    busy_write(addr, values[i] ^ 32'h0001_0040, values[i], 1, $sformatf(
               "%s, base offset %0h with another value", state, offsets[i]));
  end

  // the size is kept, ENABLE and IRQ_ENABLE are taken
  busy_write(config_addr, config_now, config_now, 0, $sformatf("%s, CONFIG with its value", state));
  busy_write(config_addr, (config_now & ~32'hF) | 32'h5, config_now, 1, $sformatf(
             "%s, CONFIG with another size", state));
  busy_write(config_addr, config_now & ~(32'h1 << CFG_IRQ_ENABLE),
             config_now & ~(32'h1 << CFG_IRQ_ENABLE), 0, $sformatf(
             "%s, CONFIG with IRQ_ENABLE cleared", state));
  busy_write(config_addr, ((config_now & ~32'hF) | 32'h2) & ~(32'h1 << CFG_IRQ_ENABLE),
             config_now & ~(32'h1 << CFG_IRQ_ENABLE), 1, $sformatf(
             "%s, CONFIG with IRQ_ENABLE cleared and another size", state));
  busy_write(config_addr, config_now, config_now, 0, $sformatf("%s, CONFIG restored", state));

  // the function is kept, WEIGHT and QUEUE_CAP are taken
  busy_write(bind_addr, binding, binding, 0, $sformatf("%s, QUEUE_BIND with its value", state));
  busy_write(bind_addr, binding ^ 32'h0000_0003, binding, 1, $sformatf(
             "%s, QUEUE_BIND with another function", state));
  busy_write(bind_addr, 32'(BUSY_FUNC) | (32'h3 << 8) | (32'h6 << 16),
             32'(BUSY_FUNC) | (32'h3 << 8) | (32'h6 << 16), 0, $sformatf(
             "%s, QUEUE_BIND with another weight and cap", state));
  busy_write(bind_addr, 32'(BUSY_FUNC ^ 1) | (32'h1 << 8) | (32'h4 << 16), binding, 1, $sformatf(
             "%s, QUEUE_BIND with another function, weight and cap", state));
endtask

task t_meet_cfg_busy();
  msl_tb_job jobs[$], held[$];
  msl_tb_axil_req polls[$];
  msl_tb_burst last_write;
  bit [31:0] status;
  bit [31:0] config_on = 32'h0000_0303;
  bit [31:0] config_off = 32'h0000_0203;
  longint wait_start;
  int first_idle = -1;
  max_cycles = 100_000;
  set_fixed_latency();
  start();
  host.setup_queue(BUSY_QUEUE, BUSY_FUNC, 3);
  busy_writes(config_on, "enabled and IDLE");

  // three jobs in flight behind a held AW channel, then the disable
  mem.aw_ready_pct = 0;
  submit_control(jobs, BUSY_QUEUE, BUSY_JOBS);
  wait_start = cycle;
  while (!aw_of_ring_valid(BUSY_FUNC, BUSY_QUEUE) && cycle - wait_start < 2000) cycles(1);
  if (!aw_of_ring_valid(BUSY_FUNC, BUSY_QUEUE))
    msl_tb_report::error("no completion write waiting at the held AW channel");
  foreach (jobs[i]) wait_until_fetched(jobs[i], "jobs in flight at the disable");
  cycles(40);
  host.write(qreg_addr(BUSY_FUNC, BUSY_QUEUE, REG_CONFIG), config_off);
  read_status(BUSY_QUEUE, status);
  if (status[ST_IDLE]) msl_tb_report::error("queue IDLE with three jobs in flight");
  busy_writes(config_off, "disabled with jobs in flight");
  submit_control(held, BUSY_QUEUE, 1);
  cycles(100);
  foreach (held[i])
    if (held[i].fetched)
      msl_tb_report::error($sformatf("%s fetched while its queue was disabled", held[i].describe()
                           ));

  // release, and IDLE after the last completion
  hold_register_port();
  mem.aw_ready_pct = 100;
  wait_start = cycle;
  do begin
    msl_tb_axil_req poll = read_req(qreg_addr(BUSY_FUNC, BUSY_QUEUE, REG_STATUS));
    axil.push(poll);
    wait_access_done(poll);
    polls.push_back(poll);
  end while (!polls[polls.size()-1].rdata[ST_IDLE] && cycle - wait_start < 2000);
  release_register_port();
  host.wait_jobs(jobs, 20_000, "jobs in flight at the disable");
  last_write = completion_write(jobs[BUSY_JOBS-1]);
  foreach (polls[i]) if (first_idle < 0 && polls[i].rdata[ST_IDLE]) first_idle = i;
  if (first_idle < 0 || last_write == null) begin
    msl_tb_report::error("IDLE did not rise after the last completion");
  end else begin
    msl_tb_report::info($sformatf(
                        "last completion AW %0d, W taken %0d, response %0d, first STATUS read with IDLE accepted %0d",
                        last_write.accept_cycle,
                        last_write.data_cycle,
                        last_write.done_cycle,
                        polls[first_idle].accept_cycle
                        ));
    if (polls[first_idle].accept_cycle <= last_write.data_cycle)
      msl_tb_report::error($sformatf(
                           "STATUS read accepted in cycle %0d shows IDLE before the last completion's W beat was taken in cycle %0d",
                           polls[first_idle].accept_cycle,
                           last_write.data_cycle
                           ));
  end
  forget_unfetched(BUSY_QUEUE);

  // disabled and IDLE, a base write is taken
  busy_write(qreg_addr(BUSY_FUNC, BUSY_QUEUE, REG_SQ_BASE_LO), 32'h0000_1000, 32'h0000_1000, 0,
             "disabled and IDLE, SQ_BASE_LO with another value");
  host.setup_queue(BUSY_QUEUE, BUSY_FUNC, 3);
  jobs.delete();
  submit_control(jobs, BUSY_QUEUE, 2);
  host.wait_jobs(jobs, 20_000, "after the queue was set up again");
  drain();
endtask

// PF FLR AND A FALLING ENABLE IN ONE SET
// The FLR of the PF and a falling func_enable of PF_MEET_G come in one
// cycle, while a completion write of PF_MEET_G waits PF_MEET_HOLD cycles for
// its response, so the set stays in service while every page is accessed.
// The FLR applies to PF_MEET_G, and only flr_done[0] pulses.
localparam int PF_MEET_G = 2;
localparam int PF_MEET_H = 5;
localparam int PF_MEET_HOLD = 600;

task t_meet_pf_flr_disable();
  string what = "PF FLR and a falling func_enable in one cycle";
  msl_tb_job marker[$], after[$];
  msl_tb_axil_req reqs[$];
  msl_tb_burst write;
  bit [15:0] generation[32];
  int pulses_before;
  int pages[3] = '{0, PF_MEET_G, PF_MEET_H};
  max_cycles = 100_000;
  set_memory_latency();
  start();
  host.setup_queue(0, 0, 3);
  host.setup_queue(PF_MEET_G, PF_MEET_G, 3);
  host.setup_queue(PF_MEET_H, PF_MEET_H, 3);
  host.write(reg_addr(0, REG_FUNC_CAP + 4 * PF_MEET_H), 32'd7);
  completion_in_flight(PF_MEET_G, PF_MEET_HOLD, marker, what);
  slot_generations(64'h1, generation);
  pulses_before = ep.sets.done_count[PF_MEET_G];

  request_set(64'h1);
  void'(disable_function(PF_MEET_G));
  cycles(4);
  hold_register_port();
  foreach (pages[i]) reqs.push_back(read_req(reg_addr(pages[i], REG_BLOCK_ID)));
  reqs.push_back(read_req(qreg_addr(PF_MEET_H, PF_MEET_H, REG_CONFIG)));
  reqs.push_back(read_req(reg_addr(0, REG_FUNC_CAP + 4 * PF_MEET_H)));
  reqs.push_back(write_req(reg_addr(0, REG_FUNC_CAP + 4 * PF_MEET_H), 32'd3));
  foreach (reqs[i]) axil.push(reqs[i]);
  wait_access_done(reqs[reqs.size()-1]);
  if (!ep.flr_pending[0])
    msl_tb_report::error($sformatf("%s: the set ended before the pages were accessed", what));
  foreach (reqs[i])
    if (!reqs[i].is_write)
      check_read(reqs[i], 32'h0, '1, $sformatf("%s: access %0d while the set is in service", what, i
                 ));
  wait_flr_done(64'h1, what);
  release_register_port();
  note_latency(0, what);

  // only the PF's pulse, after the begun completion's response
  cycles(20);
  if (ep.sets.done_count[PF_MEET_G] != pulses_before)
    msl_tb_report::error($sformatf("%s: flr_done[%0d] pulsed", what, PF_MEET_G));
  write = completion_write(marker[0]);
  if (write != null && (write.done_cycle == 0 || write.done_cycle > ep.flr_done_cycle[0]))
    msl_tb_report::error($sformatf(
                         "%s: flr_done[0] in cycle %0d before the response of the begun completion",
                         what,
                         ep.flr_done_cycle[0]
                         ));
  cycles(300);
  check_quiet_after(0, ep.flr_req_cycle[0], what);
  if (requests_after(PF_MEET_G, ep.flr_done_cycle[0]) != 0)
    msl_tb_report::error($sformatf("%s: AXI request of VF %0d after flr_done[0]", what, PF_MEET_G));
  foreach (mem.log[i]) begin
    msl_tb_burst b = mem.log[i];
    if (!b.is_write || b.user != PF_MEET_G) continue;
    foreach (b.strb[k])
    if (b.shown[k] > ep.flr_req_cycle[0] + 1 && b.strb[k] != 0)
      msl_tb_report::error($sformatf(
                           "%s: write beat %0d of %s went valid in cycle %0d, after the set began, with WSTRB %h",
                           what,
                           k,
                           b.describe(),
                           b.shown[k],
                           b.strb[k]
                           ));
  end
  clear_slow_memory();

  // PF_MEET_G is reset as by an FLR, and the write during the set was ignored
  host.expect_reg(reg_addr(0, REG_FUNC_CAP + 4 * PF_MEET_H), 32'd16, '1, $sformatf(
                  "%s: FUNC_CAP written while the set was in service", what));
  host.expect_reg(reg_addr(0, REG_QUEUE_BIND + 4 * PF_MEET_G), 32'h0004_0100, '1, $sformatf(
                  "%s: QUEUE_BIND of the disabled VF", what));
  host.expect_reg(reg_addr(PF_MEET_G, REG_BLOCK_STATUS), 32'h1, 32'h7, $sformatf(
                  "%s: BLOCK_STATUS of the disabled VF", what));
  check_after_reset(64'h1, generation, what);
  for (int q = 0; q < 64; q++) sb.qs[q].active = 0;

  // every function runs again
  ep.func_enable[PF_MEET_G] = 1;
  host.setup_queue(0, 0, 3);
  host.setup_queue(PF_MEET_G, PF_MEET_G, 3);
  host.setup_queue(PF_MEET_H, PF_MEET_H, 3);
  submit_control(after, 0, 2);
  submit_control(after, PF_MEET_G, 2);
  submit_control(after, PF_MEET_H, 2);
  host.wait_jobs(after, 20_000, $sformatf("%s: jobs after the set", what));
  drain();
endtask

// DOORBELLS BEFORE READY
// A queue is set up and rung in the first cycles after rst_n rises, long
// before the scrub ends. BLOCK_STATUS is polled, and no descriptor read may
// be valid in or before the cycle of an AR handshake whose read saw READY
// low. The doorbell is kept, so both jobs complete.
localparam int EARLY_QUEUE = 7;

task t_reset_doorbell_early();
  int funcs[2] = '{0, 9};
  max_cycles = 100_000;
  set_memory_latency();
  start();
  foreach (funcs[round]) begin
    int f = funcs[round];
    string what = $sformatf("doorbell of function %0d before READY", f);
    msl_tb_qstate st = sb.qs[EARLY_QUEUE];
    bit [63:0] sq = sq_base_of(f, EARLY_QUEUE);
    bit [63:0] cq = cq_base_of(f, EARLY_QUEUE);
    msl_tb_axil_req reqs[$];
    msl_tb_axil_req poll;
    msl_tb_job jobs[$];
    longint not_ready = -1;
    longint first_fetch = -1;
    int ready_at;

    reqs.push_back(
        write_req(
        reg_addr(0, REG_QUEUE_BIND + 4 * EARLY_QUEUE), 32'(f) | (32'h1 << 8) | (32'h4 << 16)));
    reqs.push_back(write_req(qreg_addr(f, EARLY_QUEUE, REG_SQ_BASE_LO), sq[31:0]));
    reqs.push_back(write_req(qreg_addr(f, EARLY_QUEUE, REG_SQ_BASE_HI), sq[63:32]));
    reqs.push_back(write_req(qreg_addr(f, EARLY_QUEUE, REG_CQ_BASE_LO), cq[31:0]));
    reqs.push_back(write_req(qreg_addr(f, EARLY_QUEUE, REG_CQ_BASE_HI), cq[63:32]));
    reqs.push_back(write_req(
                   qreg_addr(
                       f, EARLY_QUEUE, REG_CONFIG
                   ),
                   32'h3 | (32'h1 << CFG_ENABLE) | (32'h1 << CFG_IRQ_ENABLE)
                   ));
    reqs.push_back(write_req(qreg_addr(f, EARLY_QUEUE, REG_SQ_TAIL), 32'd2));
    reset_dut(int'(rng.range(2, 12)), reqs);

    // the scoreboard's view of the queue, in place before any fetch
    mem.fill(cq, 16 * 8, 8'h00);
    st.active = 1;
    st.func = f;
    st.sq_base = sq;
    st.cq_base = cq;
    st.size = 8;
    st.irq_enable = 1;
    st.ring_reset();
    host.sq_tail[EARLY_QUEUE]  = 0;
    host.cq_head[EARLY_QUEUE]  = 0;
    host.cq_phase[EARLY_QUEUE] = 1;
    add_control(jobs, EARLY_QUEUE, 2);
    st.tail_acked = 2;
    foreach (jobs[i]) jobs[i].doorbell_cycle = cycle;
    wait_access_done(reqs[reqs.size()-1]);
    foreach (reqs[i])
    if (reqs[i].aborted) msl_tb_report::error($sformatf("%s: setup access %0d aborted", what, i));

    // READY is polled back to back
    do begin
      poll = read_req(reg_addr(f, REG_BLOCK_STATUS));
      axil.push(poll);
      wait_access_done(poll);
      if (!poll.rdata[0]) not_ready = poll.accept_cycle;
    end while (!poll.rdata[0] && cycle - release_cycle < 4000);
    ready_at = int'(poll.accept_cycle - release_cycle);
    if (ready_at > 1024 + 16)
      msl_tb_report::error($sformatf("%s: READY read %0d cycles after reset", what, ready_at));
    host.consume[EARLY_QUEUE] = 1;
    host.wait_jobs(jobs, 20_000, what);
    foreach (mem.log[i])
    if (!mem.log[i].is_write && mem.log[i].id == 0 && mem.log[i].shown_cycle > release_cycle &&
          first_fetch < 0)
      first_fetch = mem.log[i].shown_cycle;
    msl_tb_report::info($sformatf(
                        "%s: last read with READY low accepted in cycle %0d, READY read %0d cycles after reset, first descriptor read valid in cycle %0d",
                        what,
                        not_ready,
                        ready_at,
                        first_fetch
                        ));
    if (not_ready < 0)
      msl_tb_report::error($sformatf("%s: no read saw READY low, the doorbell came too late", what
                           ));
    if (first_fetch < 0) msl_tb_report::error($sformatf("%s: no descriptor read", what));
    else if (first_fetch <= not_ready - 1)
      msl_tb_report::error($sformatf(
                           "%s: descriptor read valid in cycle %0d, while a read accepted in cycle %0d saw READY low",
                           what,
                           first_fetch,
                           not_ready
                           ));
  end
  drain();
endtask

// ZEROIZE OF A SLOT AND A JOB THAT CHECKED IT
// A P-256 sign on slot ZEROIZE_SLOT is rung, and a ZEROIZE_SLOT command for
// the slot is answered k cycles after the doorbell, for k from the first
// cycle the register port allows in steps of +ZEROIZE_STEP. The sign's
// operand read is held ZEROIZE_READ_DELAY cycles, so the key copy may wait.
// A zeroize before decode ends the job KEY_ACCESS, one after decode and before
// the end of the copy KEY_REVOKED, and a later one leaves the job running.
// The first job that runs on is let finish, and its signature must verify
// with the key it was loaded with. Later ones are ended by tamper, and the
// sweep stops ZEROIZE_PAST offsets after the first.
localparam int ZEROIZE_QUEUE = 4;
localparam int ZEROIZE_SLOT = 6;
localparam int ZEROIZE_READ_DELAY = 40;
localparam int ZEROIZE_TAMPER_AT = 600;
localparam int ZEROIZE_LAST = 300;
localparam int ZEROIZE_PAST = 3;

function int zeroize_rank(bit [7:0] status);
  case (status)
    8'h05:   return 0;
    8'h0D:   return 1;
    default: return 2;
  endcase
endfunction

task t_meet_zeroize_slot_job();
  int step = 3;
  int past = 0;
  int ran_on = 0;
  int counts[3];
  int rank_before = 0;
  int first_offset = -1;
  string outcomes = "";
  max_cycles = 600_000;
  void'($value$plusargs("ZEROIZE_STEP=%d", step));
  set_fixed_latency();
  sb.nonce_search = 1;
  start();
  host.setup_queue(ZEROIZE_QUEUE, 0, 3, 1, 1, 8);
  mem.add_slow(buffers_of(0), buffers_of(0) + 64'h4000_0000, ZEROIZE_READ_DELAY);

  // the first offset the register port allows after a write response
  begin
    msl_tb_axil_req probe = write_req(reg_addr(0, REG_FUNC_CAP + 4 * 63), 32'd16);
    wait_register_port_idle();
    axil.push(probe);
    wait_access_done(probe);
    first_offset = int'(probe.resp_cycle - probe.start_cycle) + 2;
  end

  for (
      int offset = first_offset; past < ZEROIZE_PAST && offset <= ZEROIZE_LAST; offset += step
  ) begin
    string what;
    msl_tb_job job;
    msl_tb_job jobs[$];
    msl_tb_axil_req doorbell;
    msl_tb_axil_req reqs[$];
    longint start_at;
    bit [7:0] outcome;
    bit raised;
    int taken;

    key_load(ZEROIZE_QUEUE, ZEROIZE_SLOT, random_key(), 64'h1, 8'h00);
    job = sign_job(ZEROIZE_QUEUE, 0, rng.wide256(), ZEROIZE_SLOT);
    job.allowed.delete();
    job.allowed.push_back(8'h05);
    job.allowed.push_back(8'h0D);
    job.allowed.push_back(8'h00);
    job.allowed.push_back(8'h0E);
    jobs.push_back(job);

    // the doorbell, then the zeroize aimed offset cycles after its response
    hold_register_port();
    host.put_desc(ZEROIZE_QUEUE, job);
    doorbell = doorbell_req(ZEROIZE_QUEUE);
    axil.push(doorbell);
    wait_access_done(doorbell);
    start_at = doorbell.resp_cycle + longint'(offset) - (doorbell.resp_cycle - doorbell.start_cycle);
    if (start_at <= cycle + 1)
      msl_tb_report::error($sformatf("zeroize %0d cycles after the doorbell cannot be sent", offset
                           ));
    what = $sformatf("zeroize answered %0d cycles after the doorbell", offset);
    while (cycle < start_at - 1) cycles(1);
    reqs.push_back(write_req(reg_addr(0, REG_KEY_CMD), 32'h100 | ZEROIZE_SLOT));
    send_from(reqs, start_at, what);
    model.zeroize(ZEROIZE_SLOT);
    if (reqs[0].resp_cycle != doorbell.resp_cycle + longint'(offset))
      msl_tb_report::error($sformatf(
                           "%s: the zeroize was answered in cycle %0d, not %0d",
                           what,
                           reqs[0].resp_cycle,
                           doorbell.resp_cycle + longint'(offset)
                           ));
    release_register_port();

    // a job still running is let finish once, then ended by tamper
    while (!job.done && cycle < doorbell.resp_cycle + ZEROIZE_TAMPER_AT) cycles(1);
    raised = 0;
    if (!job.done && ran_on > 0) begin
      raised = 1;
      ep.tamper = 1;
      model.tamper = 1;
    end
    host.wait_jobs(jobs, 200_000, what);
    if (ep.tamper) begin
      for (int s = 0; s < 32; s++) model.zeroize(s);
      wait_key_idle(taken);
      ep.tamper = 0;
      model.tamper = 0;
      cycles(2);
    end
    outcome = job.status;
    if (job.done && zeroize_rank(outcome) == 2) begin
      past++;
      if (outcome == 8'h00) ran_on++;
    end
    if (job.done && zeroize_rank(outcome) < 2) check_untouched(job, what);
    if (job.done && outcome == 8'h0E && !raised)
      msl_tb_report::error($sformatf("%s: TAMPER with no tamper raised", what));
    wait_key_idle(taken);
    expect_slot(ZEROIZE_SLOT, 16'h0, $sformatf("%s: slot after the zeroize", what));

    // outcomes move from KEY_ACCESS over KEY_REVOKED to running on
    if (job.done) begin
      int rank = zeroize_rank(outcome);
      counts[rank]++;
      outcomes = {outcomes, $sformatf(" %0d:%s", offset, status_name(outcome))};
      if (rank < rank_before)
        msl_tb_report::error($sformatf(
                             "%s: ended %s after a smaller offset ended %s",
                             what,
                             status_name(
                                 outcome
                             ),
                             (rank_before == 1) ? "KEY_REVOKED" : "by running on"
                             ));
      if (rank > rank_before) rank_before = rank;
    end
  end
  clear_slow_memory();
  msl_tb_report::info($sformatf("outcomes by offset:%s", outcomes));
  $display(
      "MEASURE zeroize of a slot over a sign on it, offsets from %0d in steps of %0d: %0d KEY_ACCESS, %0d KEY_REVOKED, %0d ran on (%0d to SUCCESS)",
      first_offset, step, counts[0], counts[1], counts[2], ran_on);
  if (counts[0] == 0 || counts[1] == 0 || ran_on == 0)
    msl_tb_report::error(
        "the offsets did not span the decode and the end of the key copy with a job run to its end");
  drain();
endtask

// FLR OF A TARGET FUNCTION OVER A KEY_LOAD
// A P-256 KEY_LOAD of the PF onto LOAD_MEET_SLOT, with VF LOAD_MEET_VF in its
// mask, is rung, and the FLR of the VF is sampled k cycles after the
// doorbell's response, for k from 1 one cycle at a time. An FLR whose
// set starts before the reservation leaves the load to run as usual (SUCCESS,
// slot VALID). One whose set starts after the reservation and before the
// commit cancels it (KEY_REVOKED, slot empty at flr_done), and one after the
// commit clears the slot and the load keeps SUCCESS. The outcomes must come
// in this order as k grows, and every one must be seen.
localparam int LOAD_MEET_VF = 2;
localparam int LOAD_MEET_SLOT = 7;
localparam int LOAD_MEET_LAST = 200;
localparam int LOAD_MEET_PAST = 3;

task t_meet_flr_key_load();
  int counts[3];
  int class_before = 0;
  int past = 0;
  string outcomes = "";
  max_cycles = 400_000;
  set_fixed_latency();
  start();
  host.setup_queue(0, 0, 3, 1, 1, 8);

  for (int offset = 1; past < LOAD_MEET_PAST && offset <= LOAD_MEET_LAST; offset++) begin
    string what = $sformatf(
        "FLR of VF %0d sampled %0d cycles after a KEY_LOAD's doorbell", LOAD_MEET_VF, offset
    );
    msl_tb_job load = new();
    msl_tb_job jobs[$];
    msl_tb_axil_req doorbell;
    msl_tb_axil_req reqs[$];
    bit [63:0] in_addr = host.alloc(0, 32);
    bit [255:0] d = random_key();
    bit [31:0] at_done, final_value;
    longint sampled;
    int kind;
    int taken;

    load.desc = make_desc(8'h08, 8'h00, 0, LOAD_MEET_SLOT, 32'(rng.next()), in_addr, 32, 64'h0, 0);
    load.desc.owner_mask = 64'h1 | one(LOAD_MEET_VF);
    load.allowed.push_back(8'h00);
    load.allowed.push_back(8'h0D);
    mem.poke_be(in_addr, d, 32);
    sb.add_secret(d);
    jobs.push_back(load);

    hold_register_port();
    host.put_desc(0, load);
    doorbell = doorbell_req(0);
    axil.push(doorbell);
    wait_access_done(doorbell);
    while (cycle < doorbell.resp_cycle + longint'(offset) - 1) cycles(1);
    request_set(one(LOAD_MEET_VF));
    sampled = ep.flr_req_cycle[LOAD_MEET_VF];
    if (sampled != doorbell.resp_cycle + longint'(offset))
      msl_tb_report::error($sformatf("%s: FLR sampled in cycle %0d instead", what, sampled));
    wait_flr_done(one(LOAD_MEET_VF), what);
    reqs.push_back(read_req(reg_addr(0, REG_SLOT_STATUS + 4 * LOAD_MEET_SLOT)));
    send_from(reqs, ep.flr_done_cycle[LOAD_MEET_VF] + 1, what);
    at_done = reqs[0].rdata;
    release_register_port();
    note_latency(LOAD_MEET_VF, what);
    host.wait_jobs(jobs, 20_000, what);
    host.read(reg_addr(0, REG_SLOT_STATUS + 4 * LOAD_MEET_SLOT), final_value);

    // served as usual, cancelled, or committed before the set
    if (load.status == 8'h00 && final_value[1:0] == 2'b01) kind = 0;
    else if (load.status == 8'h0D && final_value[7:0] == 8'h00) kind = 1;
    else if (load.status == 8'h00 && final_value[7:0] == 8'h00) kind = 2;
    else kind = -1;
    msl_tb_report::info($sformatf(
                        "%s: %s, SLOT_STATUS %h after flr_done in cycle %0d, %h after the load, completion in cycle %0d",
                        what,
                        status_name(
                            load.status
                        ),
                        at_done,
                        ep.flr_done_cycle[LOAD_MEET_VF],
                        final_value,
                        load.cpl_cycle
                        ));
    if (kind < 0) begin
      msl_tb_report::error(
          $sformatf("%s: ended %s with SLOT_STATUS %h", what, status_name(load.status), final_value
          ));
    end else begin
      outcomes = {outcomes, $sformatf(" %0d:%0d", offset, kind)};
      counts[kind]++;
      if (kind > 0 && at_done[7:0] != 8'h00)
        msl_tb_report::error(
            $sformatf(
            "%s: SLOT_STATUS %h in the first cycle after flr_done, expected empty", what, at_done));
      if (kind < class_before)
        msl_tb_report::error(
            $sformatf("%s: outcome %0d after a smaller offset gave %0d", what, kind, class_before));
      if (kind > class_before) class_before = kind;
      if (kind == 2) past++;
    end

    // the slot is emptied for the next round
    if (final_value[1:0] != 2'b00) begin
      host.write(reg_addr(0, REG_KEY_CMD), 32'h100 | LOAD_MEET_SLOT);
      wait_key_idle(taken);
    end
    model.zeroize(LOAD_MEET_SLOT);
    cycles(20);
  end
  msl_tb_report::info(
      $sformatf(
      "outcomes by offset (0 served, 1 cancelled, 2 committed before the set):%s", outcomes));
  $display(
      "MEASURE FLR of a target function over a KEY_LOAD, offsets from 1 one cycle at a time: %0d served as usual, %0d cancelled, %0d committed before the set",
      counts[0], counts[1], counts[2]);
  if (counts[0] == 0 || counts[1] == 0 || counts[2] == 0)
    msl_tb_report::error("the offsets did not span the reservation and the commit of the load");
  drain();
endtask

// FLR OVER THE FETCH, DECODE AND STAGING OF A JOB
// A P-256 sign of DECODE_VF is rung, and the FLR of the VF is sampled k
// cycles after the doorbell's response, for k from 1 to DECODE_LAST one
// cycle at a time. This moves the FLR over the descriptor read, its
// decode, the operand reads and the start of the program. The job is dropped
// with no completion and no result byte, nothing of the VF goes out after
// flr_done, and a control job of the PF completes after each set.
localparam int DECODE_VF = 3;
localparam int DECODE_LAST = 45;

task t_meet_flr_fetch_decode();
  longint first_read = -1;
  longint first_stage = -1;
  max_cycles = 200_000;
  set_fixed_latency();
  start();
  host.setup_queue(0, 0, 3, 1, 1, 8);

  for (int offset = 1; offset <= DECODE_LAST; offset++) begin
    string what = $sformatf(
        "FLR of VF %0d sampled %0d cycles after the doorbell of its sign", DECODE_VF, offset
    );
    msl_tb_job job, after[$];
    msl_tb_axil_req doorbell;
    bit [15:0] generation[32];
    longint sampled;

    host.setup_queue(DECODE_VF, DECODE_VF, 3);
    job = victim(sign_job(DECODE_VF, random_key(), rng.wide256()));
    slot_generations(one(DECODE_VF), generation);
    hold_register_port();
    host.put_desc(DECODE_VF, job);
    doorbell = doorbell_req(DECODE_VF);
    axil.push(doorbell);
    wait_access_done(doorbell);
    while (cycle < doorbell.resp_cycle + longint'(offset) - 1) cycles(1);
    request_set(one(DECODE_VF));
    sampled = ep.flr_req_cycle[DECODE_VF];
    if (sampled != doorbell.resp_cycle + longint'(offset))
      msl_tb_report::error($sformatf("%s: FLR sampled in cycle %0d instead", what, sampled));
    wait_flr_done(one(DECODE_VF), what);
    release_register_port();
    note_latency(DECODE_VF, what);
    if (first_read < 0 && job.fetched) first_read = offset;
    if (first_stage < 0 && job.first_stage_cycle >= 0) first_stage = offset;
    cycles(300);
    check_quiet_after(DECODE_VF, sampled, what);
    check_untouched(job, what);
    check_after_reset(one(DECODE_VF), generation, what);

    submit_control(after, 0, 1);
    host.wait_jobs(after, 20_000, $sformatf("%s: PF job after the set", what));
  end
  $display(
      "MEASURE FLR over a sign's fetch and decode, offsets 1 to %0d: descriptor read from offset %0d, operand read from %0d, flr_done worst %0d cycles",
      DECODE_LAST, first_read, first_stage, set_worst_done);
  if (first_read < 0 || first_stage < 0)
    msl_tb_report::error("the offsets did not reach the descriptor read and the operand reads");
  drain();
endtask

// STATUS JUST AFTER A FAILED COMPLETION WRITE
// The completion write of a job on ERROR_QUEUE is answered with SLVERR, and
// a STATUS read is aimed so that its AR handshake comes k cycles after that
// B handshake, for k from ERROR_FIRST to ERROR_LAST. From 2 cycles on the
// read must show ERROR and CPL_ERROR.
localparam int ERROR_QUEUE = 5;
localparam int ERROR_FIRST = -1;
localparam int ERROR_LAST = 4;

task t_cpl_error_status();
  msl_tb_job jobs[$];
  msl_tb_axil_req doorbell, probe;
  longint b_after, read_lead;
  int earliest = -1;
  max_cycles = 100_000;
  set_fixed_latency();
  start();
  host.setup_queue(ERROR_QUEUE, 0, 3);

  // calibration: the doorbell to the completion's B, a read's start to its AR
  hold_register_port();
  jobs.push_back(undefined_job(ERROR_QUEUE));
  host.put_desc(ERROR_QUEUE, jobs[0]);
  doorbell = doorbell_req(ERROR_QUEUE);
  axil.push(doorbell);
  wait_access_done(doorbell);
  host.wait_jobs(jobs, 20_000, "calibration");
  probe = read_req(reg_addr(0, REG_BLOCK_ID));
  axil.push(probe);
  wait_access_done(probe);
  read_lead = probe.accept_cycle - probe.start_cycle;
  b_after = (completion_write(jobs[0]) == null) ? 40 :
      completion_write(jobs[0]).done_cycle - doorbell.resp_cycle;
  release_register_port();
  cycles(50);

  for (int offset = ERROR_FIRST; offset <= ERROR_LAST; offset++) begin
    string what = $sformatf("STATUS read aimed %0d cycles after a failed completion write", offset);
    msl_tb_qstate st;
    msl_tb_job job;
    msl_tb_axil_req reqs[$];
    msl_tb_burst write;
    bit [63:0] slot_addr;
    longint start_at;
    int after;

    host.setup_queue(ERROR_QUEUE, 0, 3);
    st = sb.qs[ERROR_QUEUE];
    slot_addr = st.cq_base + 64'(16 * st.cq_tail);
    mem.add_error(slot_addr, slot_addr + 64'd16, 2'b10, 0, 1, 1);
    job = undefined_job(ERROR_QUEUE);
    job.cpl_rule = msl_tb_job::CPL_OPTIONAL;
    jobs.delete();
    jobs.push_back(job);
    hold_register_port();
    host.put_desc(ERROR_QUEUE, job);
    doorbell = doorbell_req(ERROR_QUEUE);
    axil.push(doorbell);
    wait_access_done(doorbell);
    start_at = doorbell.resp_cycle + b_after + longint'(offset) - read_lead;
    if (start_at <= cycle + 1)
      msl_tb_report::error($sformatf("%s: the read cannot be sent in its cycle", what));
    while (cycle < start_at - 1) cycles(1);
    reqs.push_back(read_req(qreg_addr(0, ERROR_QUEUE, REG_STATUS)));
    send_from(reqs, start_at, what);
    release_register_port();
    host.wait_jobs(jobs, 20_000, what);
    write = completion_write(job);
    if (write == null || write.done_cycle == 0) begin
      msl_tb_report::error($sformatf("%s: the failing completion write is not in the log", what));
      continue;
    end
    after = int'(reqs[0].accept_cycle - write.done_cycle);
    msl_tb_report::info(
        $sformatf("%s: AR %0d cycles after the B handshake, STATUS %h", what, after, reqs[0].rdata
        ));
    if (reqs[0].rdata[ST_ERROR] && reqs[0].rdata[ST_CPL_ERROR] && (earliest < 0 || after < earliest))
      earliest = after;
    if (after >= 2 && !(reqs[0].rdata[ST_ERROR] && reqs[0].rdata[ST_CPL_ERROR]))
      msl_tb_report::error($sformatf(
                           "%s: STATUS %h with its AR %0d cycles after the failed write's B lacks ERROR or CPL_ERROR",
                           what,
                           reqs[0].rdata,
                           after
                           ));
    cycles(50);
  end
  $display("MEASURE STATUS shows a failed completion write from %0d cycles after its B handshake",
           earliest);
  if (earliest < 0) msl_tb_report::error("no STATUS read showed the failed completion write");
  drain();
endtask
