// FUNCTION RESETS THAT MEET OTHER REQUESTS
// VF 1 (MEET_G) has queue 1 and is reset first when a set must be in service,
// VF 2 (MEET_F) has queue 2 and is disabled, VF 3 (MEET_H) has queue 3 and its
// FLR joins the set of MEET_F, whose end is then seen as flr_done[MEET_H].
// The PF has queues 0 and 8. Slot 4 belongs to MEET_F and slot 5 to the PF.
localparam int MEET_G = 1;
localparam int MEET_F = 2;
localparam int MEET_H = 3;
localparam int MEET_HOLD = 280;  // extra write response latency, within the bound
localparam int MEET_DESC_DELAY = 60;

// Queues and slots of the meeting tests, set up again where a reset cleared them
task meets_setup();
  if (!sb.qs[0].active || sb.qs[0].flr_frozen) host.setup_queue(0, 0, 4, 1, 1, 8);
  if (!sb.qs[8].active || sb.qs[8].flr_frozen) host.setup_queue(8, 0, 3, 1, 1, 8);
  for (int f = MEET_G; f <= MEET_H; f++)
    if (!sb.qs[f].active || sb.qs[f].flr_frozen) host.setup_queue(f, f, 3);
  if (model.slot_state[4] == SLOT_EMPTY) load_slot(4, one(MEET_F));
  if (model.slot_state[5] == SLOT_EMPTY) load_slot(5, 64'h1);
endtask

// A falling func_enable: the function's queues may end early and send no
// interrupt from the next cycle, and the host stops reading their rings.
// Returns the cycle in which the design samples the fall.
function longint disable_function(int f);
  for (int q = 0; q < 64; q++) begin
    if (sb.qs[q].active && sb.qs[q].func == f) begin
      sb.qs[q].freeze(cycle + 1);
      host.consume[q]  = 0;
      saved_consume[q] = 0;
    end
  end
  ep.func_enable[f] = 0;
  return cycle + 1;
endfunction

// Queues of f back in the scoreboard's normal rules. Jobs that the set
// dropped leave the ring first, so the next completion is matched in order.
function void thaw_function(int f, msl_tb_job dropped[$]);
  foreach (dropped[i]) if (!dropped[i].done) dropped[i].dropped = 1;
  for (int q = 0; q < 64; q++) begin
    if (sb.qs[q].active && sb.qs[q].func == f) begin
      sb.qs[q].flr_frozen = 0;
      sb.qs[q].frozen_cycle = -1;
      host.consume[q] = 1;
    end
  end
endfunction

// AXI requests of f whose valid first went high inside (from, to]
function int requests_between(int f, longint from, longint to, bit fetches_only = 0);
  int count = 0;
  foreach (mem.log[i]) begin
    msl_tb_burst b = mem.log[i];
    if (b.user != f || b.shown_cycle <= from || b.shown_cycle > to) continue;
    if (fetches_only && (b.is_write || b.id != 0)) continue;
    count++;
  end
  return count;
endfunction

// The completion write of f's ring whose AW first went valid after a cycle
function msl_tb_burst completion_after(int f, int q, longint from);
  bit [63:0] base = cq_base_of(f, q);
  foreach (mem.log[i]) begin
    msl_tb_burst b = mem.log[i];
    if (b.is_write && b.id == 0 && b.addr >= base && b.addr < base + 64'h1000 && b.shown_cycle > from)
      return b;
  end
  return null;
endfunction

function bit aw_of_ring_valid(int f, int q);
  bit [63:0] base = cq_base_of(f, q);
  return vif.m_axi_awvalid && vif.m_axi_awid == 0 && vif.m_axi_awaddr >= base &&
      vif.m_axi_awaddr < base + 64'h1000;
endfunction

function bit w_valid_now();
  return vif.m_axi_wvalid;
endfunction

// The function's queue keeps its registers over a disable, its SQ head has
// passed every job rung before the end of the set, and the slot it owns
// stays.
task expect_kept(int f, int q, string what);
  host.expect_reg(qreg_addr(f, q, REG_SQ_BASE_LO), sq_base_of(f, q) & 64'hFFFF_FFFF, '1, $sformatf(
                  "%s: SQ_BASE_LO of the disabled function", what));
  host.expect_reg(qreg_addr(f, q, REG_CONFIG), 32'h0000_0303, '1, $sformatf(
                  "%s: CONFIG of the disabled function", what));
  host.expect_reg(qreg_addr(f, q, REG_STATUS), 32'(host.sq_tail[q]) | 32'h0001_0000, 32'h0001_0FFF,
                  $sformatf("%s: SQ_HEAD past the dropped jobs", what));
  for (int s = 4; s <= 5; s++) expect_slot(s, model.slot_status_low(s), what);
endtask

// Nothing of f goes out on the memory port while its disable waits or is in
// service, whatever func_enable does meanwhile.
function void check_disabled_quiet(int f, longint fall, longint set_end, string what);
  int fetches = requests_between(f, fall + msl_tb_scoreboard::FETCH_SLACK, set_end, 1);
  int others = requests_between(f, fall + msl_tb_scoreboard::FETCH_SLACK, set_end) - fetches;
  if (fetches != 0)
    msl_tb_report::error($sformatf(
                         "%s: %0d descriptor reads of function %0d before its set ended in cycle %0d",
                         what,
                         fetches,
                         f,
                         set_end
                         ));
  if (others != 0)
    msl_tb_report::error($sformatf(
                         "%s: %0d other requests of function %0d before its set ended in cycle %0d",
                         what,
                         others,
                         f,
                         set_end
                         ));
endfunction

// FUNC_ENABLE RISES WHILE ITS DISABLE WAITS OR IS IN SERVICE
// Round 0 lowers func_enable of MEET_F while the set of MEET_G is in service
// and raises it again while the disable waits. Round 1 lowers it with the FLR
// of MEET_H in one cycle and raises it while that set is in service. In both
// the disable is served once, the running sign of MEET_F is dropped, and jobs
// rung meanwhile are fetched only after the set.
task t_meet_enable_rise();
  msl_tb_job pf_sign[$];
  max_cycles = 300_000;
  set_memory_latency();
  start();
  meets_setup();
  pf_sign.push_back(sign_job(0, random_key(), rng.wide256()));
  submit_staged(0, pf_sign[0], "PF sign beside the sets");

  for (int round = 0; round < 2; round++) begin
    string what = (round == 0) ? "func_enable rises while its disable waits" :
        "func_enable rises while its disable is in service";
    msl_tb_job dropped[$], held[$], pf_jobs[$], marker[$];
    bit [15:0] generation[32];
    bit [63:0] reset_mask = (round == 0) ? (one(MEET_G) | one(MEET_H)) : one(MEET_H);
    int pulses_before = ep.sets.done_count[MEET_F];
    longint fall, rise, set_end;

    dropped.push_back(victim(sign_job(MEET_F, random_key(), rng.wide256(), 4)));
    submit_staged(MEET_F, dropped[0], what);
    submit_control(pf_jobs, 8, 3);
    cycles(500);
    slot_generations(reset_mask, generation);

    if (round == 0) begin
      completion_in_flight(MEET_G, MEET_HOLD, marker, what);
      request_set(one(MEET_G));
      cycles(20);
      if (!ep.sets.in_service(MEET_G))
        msl_tb_report::error($sformatf("%s: the set of VF %0d is not in service", what, MEET_G));
    end else begin
      completion_in_flight(MEET_H, MEET_HOLD, marker, what);
    end
    fall = disable_function(MEET_F);
    request_set(one(MEET_H));
    cycles(1);
    if (round == 0 && !ep.sets.waits(MEET_F))
      msl_tb_report::error($sformatf("%s: the disable does not wait", what));
    if (round == 1) cycles(30);

    // rung while disabled, then the rise, then rung again
    add_control(held, MEET_F, 2);
    host.ring(MEET_F);
    if (round == 0 ? !ep.sets.waits(MEET_F) : !ep.sets.in_service(MEET_F))
      msl_tb_report::error($sformatf("%s: the set ended before func_enable rose", what));
    ep.func_enable[MEET_F] = 1;
    rise = cycle + 1;
    cycles(5);
    submit_control(held, MEET_F, 1);

    // The held jobs may complete and interrupt as soon as the set ends.
    wait_flr_done(reset_mask, what);
    set_end = ep.flr_done_cycle[MEET_H];
    thaw_function(MEET_F, dropped);
    msl_tb_report::info($sformatf("%s: fall %0d, rise %0d, set end %0d", what, fall, rise, set_end
                        ));
    cycles(300);
    for (int f = MEET_G; f <= MEET_H; f++) begin
      if (!reset_mask[f] || ep.flr_pending[f]) continue;
      note_latency(f, what);
      check_quiet_after(f, ep.flr_req_cycle[f], what);
    end
    check_disabled_quiet(MEET_F, fall, set_end, what);
    if (ep.sets.done_count[MEET_F] != pulses_before)
      msl_tb_report::error($sformatf("%s: flr_done for a falling enable", what));
    clear_slow_memory();
    check_after_reset(reset_mask, generation, what);

    // the jobs rung meanwhile run after the set, past the dropped sign
    host.wait_jobs(held, 50_000, $sformatf("%s: jobs rung around the rise", what));
    foreach (held[i])
    if (held[i].fetch_cycle >= 0 && held[i].fetch_cycle <= set_end)
      msl_tb_report::error($sformatf(
                           "%s: %s fetched in cycle %0d, before the set ended",
                           what,
                           held[i].describe(),
                           held[i].fetch_cycle
                           ));
    expect_kept(MEET_F, MEET_F, what);
    check_untouched(dropped[0], what);
    host.wait_jobs(pf_jobs, 50_000, $sformatf("%s: PF jobs", what));
    meets_setup();
  end

  host.wait_jobs(pf_sign, 200_000, "PF sign beside the sets");
  if (!pf_sign[0].done || pf_sign[0].status != 8'h00)
    msl_tb_report::error("PF sign beside the sets did not complete SUCCESS");
  $display("MEASURE flr_done worst case, func_enable rising in a disable: %0d cycles (%s)",
           set_worst_done, set_worst_case);
  write_signatures("meet_enable_rise");
  drain();
endtask

// A COMPLETION BEGUN BEFORE A DISABLE
// The completion write of a control job of MEET_F has its AW held when MEET_F
// is disabled, in one set with the FLR of MEET_H. Its W beat comes after the
// first cycle of the set and still carries the completion, which is written
// exactly once and raises no interrupt. Round 0 releases the AW at once, round
// 1 after 20 cycles and round 2 after 200, so the beat meets the set early,
// late or after its end. A completion kept at the queue manager over a
// disable and then met by an FLR is not reached by this stimulus.
task t_meet_disable_cpl();
  int release_after[3] = '{0, 20, 200};
  max_cycles = 300_000;
  set_memory_latency();
  start();
  meets_setup();

  for (int round = 0; round < 3; round++) begin
    string what = $sformatf(
        "completion begun before a disable, AW released after %0d cycles", release_after[round]
    );
    msl_tb_job kept, dropped[$];
    msl_tb_burst first, again;
    bit [15:0] generation[32];
    longint start_cycle, fall, set_end, wait_start;

    slot_generations(one(MEET_H), generation);
    start_cycle = cycle;
    mem.aw_ready_pct = 0;
    kept = control_job(MEET_F, MEET_F);
    kept.cpl_rule = msl_tb_job::CPL_OPTIONAL;
    host.submit(MEET_F, kept);
    wait_start = cycle;
    while (!aw_of_ring_valid(MEET_F, MEET_F) && cycle - wait_start < 2000) cycles(1);
    if (!aw_of_ring_valid(MEET_F, MEET_F))
      msl_tb_report::error($sformatf("%s: no completion write of the control job", what));
    fall = disable_function(MEET_F);
    request_set(one(MEET_H));
    cycles(release_after[round]);
    mem.aw_ready_pct = 100;
    wait_flr_done(one(MEET_H), what);
    set_end = ep.flr_done_cycle[MEET_H];
    wait_start = cycle;
    do begin
      cycles(1);
      first = completion_after(MEET_F, MEET_F, start_cycle);
    end while ((first == null || first.done_cycle == 0) && cycle - wait_start < 1000);

    if (first == null || first.done_cycle == 0) begin
      msl_tb_report::error($sformatf("%s: the completion write got no response", what));
    end else begin
      msl_tb_report::info($sformatf(
                          "%s: AW valid %0d, W valid %0d WSTRB %h, response %0d, fall %0d, set end %0d",
                          what,
                          first.shown_cycle,
                          (first.shown.size() > 0) ? first.shown[0] : -1,
                          (first.strb.size() > 0) ? first.strb[0] : 16'hx,
                          first.done_cycle,
                          fall,
                          set_end
                          ));
      if (first.shown.size() != 1 || first.strb[0] != 16'hFFFF)
        msl_tb_report::error(
            $sformatf("%s: the completion begun before the disable did not carry its data", what));
      cycles(300);
      again = completion_after(MEET_F, MEET_F, first.shown_cycle);
      if (again != null)
        msl_tb_report::error(
            $sformatf("%s: the completion was written again in cycle %0d", what, again.shown_cycle
            ));
    end

    // the ring goes on from the next slot
    clear_slow_memory();
    thaw_function(MEET_F, dropped);
    ep.func_enable[MEET_F] = 1;
    check_after_reset(one(MEET_H), generation, what);
    meets_setup();
    begin
      msl_tb_job after[$];
      submit_control(after, MEET_F, 1);
      host.wait_jobs(after, 50_000, $sformatf("%s: next job of the ring", what));
    end
    note_latency(MEET_H, what);
  end
  $display(
      "MEASURE flr_done worst case beside a completion begun before a disable: %0d cycles (%s)",
      set_worst_done, set_worst_case);
  drain();
endtask

// A COMPLETION KEPT OVER A DISABLE, THEN AN FLR
// The AW channel is held with the completion write of MEET_G on it, and the
// memory master takes the completion of a control job of PF queue 8 behind
// it. A control job of MEET_F then ends, and its completion waits at the
// queue manager. The AW channel is released, and func_enable of MEET_F falls
// 0 to KEPT_OFFSETS - 1 cycles later in the cycle of the FLR of MEET_G, so
// the set of both starts at each point of the queue manager's hand-over of
// that completion. The slow write response of MEET_G keeps the set long.
// Each offset runs twice. The first run lets the set end, which shows
// whether the completion was begun before the fall (written during the
// set), kept (written after it) or dropped. The second requests the FLR of
// MEET_F while the set is in service, so the FLR waits behind it and a kept
// completion is never written. The queue is then accessed in the first
// cycle after flr_done, with the STATUS read or the doorbell first by turns.
// At least one offset must keep the completion.
localparam int KEPT_SETTLE = 40;  // cycles for a job to end after its fetch
localparam int KEPT_FLR_AFTER = 20;  // cycles into the set
localparam int KEPT_OFFSETS = 16;

// No request of a function after its flr_done, and no write beat of it that
// is first valid after the first cycle of its set enables a byte.
function void check_quiet_behind(int f, longint set_start, string what);
  if (requests_after(f, ep.flr_done_cycle[f]) != 0)
    msl_tb_report::error($sformatf("%s: AXI request of function %0d after flr_done", what, f));
  foreach (mem.log[i]) begin
    msl_tb_burst b = mem.log[i];
    if (!b.is_write || b.user != f) continue;
    foreach (b.strb[k])
    if (b.shown[k] > set_start && b.strb[k] != 0)
      msl_tb_report::error($sformatf(
                           "%s: write beat %0d of %s went valid in cycle %0d, after its set began in cycle %0d, with WSTRB %h",
                           what,
                           k,
                           b.describe(),
                           b.shown[k],
                           set_start,
                           b.strb[k]
                           ));
  end
endfunction

task t_meet_cpl_kept_flr();
  int outcomes[3];  // begun, kept, dropped, over the runs without an FLR
  max_cycles = 400_000;
  set_memory_latency();
  start();
  meets_setup();

  for (int run = 0; run < 2 * KEPT_OFFSETS; run++) begin
    int offset = run / 2;
    bit with_flr = (run % 2) == 1;
    string what = $sformatf("fall %0d cycles after the AW release, no FLR", offset);
    msl_tb_job kept, ahead, marker[$], others[$], dropped[$], after[$];
    msl_tb_burst kept_write;
    msl_tb_axil_req reqs[$];
    msl_tb_axil_req access, doorbell;
    bit [15:0] generation[32];
    bit [63:0] reset_mask = one(MEET_G) | (with_flr ? one(MEET_F) : 64'h0);
    longint start_cycle, fall, set_end, quiet_end, wait_start;
    int outcome, stray;

    if (with_flr && offset % 2 == 0)
      what = $sformatf(
          "fall %0d cycles after the AW release, FLR behind the set, STATUS read first", offset
      );
    else if (with_flr)
      what = $sformatf(
          "fall %0d cycles after the AW release, FLR behind the set, doorbell first", offset
      );
    slot_generations(reset_mask, generation);
    start_cycle = cycle;

    // completions of MEET_G and queue 8 held at the memory master
    mem.aw_ready_pct = 0;
    mem.add_slow_write(cq_base_of(MEET_G, MEET_G), cq_base_of(MEET_G, MEET_G) + 64'h1000,
                       MEET_HOLD);
    marker.push_back(control_job(MEET_G, MEET_G));
    marker[0].cpl_rule = msl_tb_job::CPL_OPTIONAL;
    host.submit(MEET_G, marker[0]);
    wait_start = cycle;
    while (!aw_of_ring_valid(MEET_G, MEET_G) && cycle - wait_start < 2000) cycles(1);
    if (!aw_of_ring_valid(MEET_G, MEET_G))
      msl_tb_report::error($sformatf(
                           "%s: no completion write of VF %0d on the AW channel", what, MEET_G));
    ahead = control_job(8, 0);
    others.push_back(ahead);
    host.submit(8, ahead);
    wait_until_fetched(ahead, what);
    cycles(KEPT_SETTLE);

    // a job of MEET_F ends behind them
    kept = control_job(MEET_F, MEET_F);
    kept.cpl_rule = msl_tb_job::CPL_OPTIONAL;
    host.submit(MEET_F, kept);
    wait_until_fetched(kept, what);
    cycles(KEPT_SETTLE);
    if (completion_after(MEET_F, MEET_F, start_cycle) != null)
      msl_tb_report::error(
          $sformatf("%s: the completion of VF %0d passed the held AW channel", what, MEET_F));

    // the disable and the FLR of MEET_G in one set
    add_control(others, 0, 2);
    add_control(others, MEET_H, 2);
    mem.aw_ready_pct = 100;
    cycles(offset);
    fall = disable_function(MEET_F);
    request_set(one(MEET_G));
    cycles(KEPT_FLR_AFTER);
    if (!ep.sets.in_service(MEET_F) || !ep.sets.in_service(MEET_G))
      msl_tb_report::error(
          $sformatf("%s: the disable and the FLR of VF %0d are not in service", what, MEET_G));

    // FLR of MEET_F behind the set
    if (with_flr) begin
      ep.request_flr(MEET_F);
      cycles(1);
      expect_waiting(MEET_F, what);
    end
    host.ring(0);
    host.ring(MEET_H);
    if (with_flr) hold_register_port();
    wait_flr_done(one(MEET_G), what);
    set_end   = ep.flr_done_cycle[MEET_G];
    quiet_end = set_end;

    if (with_flr) begin
      wait_flr_done(one(MEET_F), what);
      quiet_end = ep.flr_done_cycle[MEET_F];
      access = read_req(qreg_addr(MEET_F, MEET_F, REG_STATUS));
      doorbell = write_req(qreg_addr(MEET_F, MEET_F, REG_SQ_TAIL), 32'(BAD_TAIL));
      in_order(reqs, access, doorbell, offset % 2);
      send_from(reqs, ep.flr_done_cycle[MEET_F] + 1, what);
      check_read(access, (offset % 2 == 0) ? 32'h0001_0000 : STATUS_BAD_DOORBELL, '1, $sformatf(
                 "%s: STATUS in the first cycle after flr_done", what));
      release_register_port();
      if (ep.flr_done_cycle[MEET_F] >= 0 && ep.flr_done_cycle[MEET_F] <= set_end)
        msl_tb_report::error($sformatf(
                             "%s: flr_done[%0d] in cycle %0d, not after the set that ended in cycle %0d",
                             what,
                             MEET_F,
                             ep.flr_done_cycle[MEET_F],
                             set_end
                             ));
      note_latency(MEET_F, what);
    end

    // the completion write of MEET_F
    wait_start = cycle;
    do begin
      cycles(1);
      kept_write = completion_after(MEET_F, MEET_F, start_cycle);
    end while ((with_flr || kept_write == null || kept_write.done_cycle == 0) &&
               cycle - wait_start < 400);
    outcome = (kept_write == null) ? 2 : (kept_write.shown_cycle <= set_end) ? 0 : 1;
    if (outcome != 2 && (kept_write.strb.size() != 1 || kept_write.strb[0] != 16'hFFFF || !kept.done))
      msl_tb_report::error($sformatf(
                           "%s: the completion of VF %0d did not carry its data", what, MEET_F));
    if (outcome == 0 && with_flr && ep.flr_done_cycle[MEET_F] >= 0 &&
        (kept_write.done_cycle == 0 || kept_write.done_cycle > ep.flr_done_cycle[MEET_F]))
      msl_tb_report::error(
          $sformatf("%s: flr_done[%0d] before the response of its begun completion", what, MEET_F));
    if (outcome == 1 && with_flr)
      msl_tb_report::error($sformatf(
                           "%s: the kept completion was written, AW valid in cycle %0d, FLR sampled in cycle %0d, set end %0d",
                           what,
                           kept_write.shown_cycle,
                           ep.flr_req_cycle[MEET_F],
                           set_end
                           ));
    if (!with_flr) outcomes[outcome]++;
    msl_tb_report::info($sformatf(
                        "%s: fall %0d, set end %0d, completion of VF %0d %s",
                        what,
                        fall,
                        set_end,
                        MEET_F,
                        (outcome == 2) ? "not written" : $sformatf(
                            "AW valid %0d", kept_write.shown_cycle
                        )
                        ));

    // nothing else of MEET_F on the memory port
    cycles(300);
    stray = requests_between(MEET_F, fall + msl_tb_scoreboard::FETCH_SLACK, quiet_end);
    if (outcome == 0 && kept_write.shown_cycle > fall + msl_tb_scoreboard::FETCH_SLACK) stray--;
    if (stray != 0)
      msl_tb_report::error($sformatf(
                           "%s: %0d requests of VF %0d between its fall and cycle %0d",
                           what,
                           stray,
                           MEET_F,
                           quiet_end
                           ));
    if (!ep.flr_pending[MEET_G]) begin
      note_latency(MEET_G, what);
      check_quiet_after(MEET_G, ep.flr_req_cycle[MEET_G], what);
    end
    if (with_flr && !ep.flr_pending[MEET_F]) check_quiet_behind(MEET_F, set_end + 1, what);
    clear_slow_memory();

    // ring state after the sets
    if (with_flr) begin
      expect_doorbell_taken(MEET_F, MEET_F, what);
      ep.func_enable[MEET_F] = 1;
    end else begin
      if (!kept.done) dropped.push_back(kept);
      thaw_function(MEET_F, dropped);
      ep.func_enable[MEET_F] = 1;
      expect_kept(MEET_F, MEET_F, what);
    end
    check_after_reset(reset_mask, generation, what);

    // every other function completes, and MEET_F runs again
    host.wait_jobs(others, 20_000, $sformatf("%s: jobs of other functions", what));
    meets_setup();
    submit_control(after, MEET_F, 1);
    host.wait_jobs(after, 20_000, $sformatf("%s: job of VF %0d after the sets", what, MEET_F));
  end
  $display(
      "MEASURE completion of VF %0d over %0d offsets of its fall: %0d begun, %0d kept, %0d dropped",
      MEET_F, KEPT_OFFSETS, outcomes[0], outcomes[1], outcomes[2]);
  if (outcomes[1] == 0)
    msl_tb_report::error(
        $sformatf("no offset of the fall kept the completion of VF %0d over the disable", MEET_F));
  $display("MEASURE flr_done worst case behind a set with a kept completion: %0d cycles (%s)",
           set_worst_done, set_worst_case);
  drain();
endtask

// TAMPER DURING A DISABLE
// Round 0 raises tamper while the disable of MEET_F waits behind the set of
// MEET_G, round 1 while it is in service with the FLR of MEET_H. The running
// sign of MEET_F is dropped without a completion, the PF's jobs end by the
// tamper rule, every slot is zeroized, and MEET_F keeps its ring.
task t_meet_disable_tamper();
  max_cycles = 300_000;
  set_memory_latency();
  start();
  meets_setup();

  for (int round = 0; round < 2; round++) begin
    string what = (round == 0) ? "tamper while a disable waits" : "tamper while a disable is in service";
    msl_tb_job dropped[$], pf_jobs[$], marker[$], after[$], maybe[$];
    bit [7:0] own[$];
    int own_first[$];
    bit [15:0] generation[32];
    bit [63:0] reset_mask = (round == 0) ? (one(MEET_G) | one(MEET_H)) : one(MEET_H);
    longint fall, raised_at, set_end;
    int taken;

    dropped.push_back(victim(sign_job(MEET_F, random_key(), rng.wide256(), 4)));
    submit_staged(MEET_F, dropped[0], what);
    pf_jobs.push_back(sign_job(0, random_key(), rng.wide256()));
    submit_staged(0, pf_jobs[0], what);
    submit_control(pf_jobs, 8, 2);
    cycles(300);
    foreach (pf_jobs[i]) begin
      own_first.push_back(own.size());
      foreach (pf_jobs[i].allowed[k]) own.push_back(pf_jobs[i].allowed[k]);
      if (!pf_jobs[i].allows(8'h0E)) pf_jobs[i].allowed.push_back(8'h0E);
    end
    own_first.push_back(own.size());
    slot_generations(64'h1, generation);

    if (round == 0) begin
      completion_in_flight(MEET_G, MEET_HOLD, marker, what);
      request_set(one(MEET_G));
      cycles(2);

      // a job of MEET_F whose descriptor returns while its disable waits
      mem.add_slow(sq_base_of(MEET_F, MEET_F), sq_base_of(MEET_F, MEET_F) + 64'h1000,
                   MEET_DESC_DELAY);
      maybe.push_back(control_job(MEET_F, MEET_F));
      maybe[0].allowed.delete();
      maybe[0].allowed.push_back(8'h0E);
      maybe[0].cpl_rule = msl_tb_job::CPL_OPTIONAL;
      host.submit(MEET_F, maybe[0]);
      wait_until_fetched(maybe[0], what);
    end else begin
      completion_in_flight(MEET_H, MEET_HOLD, marker, what);
    end
    fall = disable_function(MEET_F);
    request_set(one(MEET_H));
    cycles((round == 0) ? 10 : 30);
    if (round == 0 ? !ep.sets.waits(MEET_F) : !ep.sets.in_service(MEET_F))
      msl_tb_report::error($sformatf("%s: the disable is not where the test needs it", what));
    ep.tamper = 1;
    model.tamper = 1;
    raised_at = cycle;

    wait_flr_done(reset_mask, what);
    set_end = ep.flr_done_cycle[MEET_H];
    host.wait_jobs(pf_jobs, 20_000, $sformatf("%s: PF jobs", what));
    foreach (pf_jobs[i]) begin
      bit [7:0] mine[$];
      for (int k = own_first[i]; k < own_first[i+1]; k++) mine.push_back(own[k]);
      check_tamper_rule(pf_jobs[i], mine, raised_at, what);
    end
    cycles(300);
    for (int f = MEET_G; f <= MEET_H; f++) begin
      if (!reset_mask[f] || ep.flr_pending[f]) continue;
      note_latency(f, what);
      check_quiet_after(f, ep.flr_req_cycle[f], what);
    end
    check_disabled_quiet(MEET_F, fall, set_end, what);
    if (maybe.size() > 0 && maybe[0].done)
      msl_tb_report::info(
          $sformatf(
          "%s: the job ended in the wait was written %s", what, status_name(maybe[0].status)));

    // every slot is zeroized, the slot jobs wait for tamper to fall
    host.expect_reg(reg_addr(0, REG_BLOCK_STATUS), 32'h3, 32'h3, $sformatf("%s: BLOCK_STATUS", what
                    ));
    for (int s = 0; s < 32; s++) model.zeroize(s);
    for (int s = 0; s < 32; s++) begin
      bit [15:0] now;
      expect_slot(s, 16'h0, $sformatf("%s: with tamper high", what));
      if (generation[s] == 16'hFFFF) continue;
      slot_generation(s, now);
      if (now == generation[s])
        msl_tb_report::error($sformatf("%s: generation of SLOT_STATUS[%0d] unchanged", what, s));
    end
    wait_key_idle(taken);
    clear_slow_memory();
    ep.tamper = 0;
    model.tamper = 0;
    cycles(2);
    check_after_reset(reset_mask, generation, what);

    // the disabled function keeps its ring and runs again
    ep.func_enable[MEET_F] = 1;
    thaw_function(MEET_F, dropped);
    foreach (maybe[i]) if (!maybe[i].done) maybe[i].dropped = 1;
    submit_control(after, MEET_F, 2);
    host.wait_jobs(after, 50_000, $sformatf("%s: after tamper", what));
    expect_kept(MEET_F, MEET_F, what);
    check_untouched(dropped[0], what);
    meets_setup();
  end
  $display("MEASURE flr_done worst case with tamper in a disable: %0d cycles (%s)", set_worst_done,
           set_worst_case);
  drain();
endtask

// KEY_LOAD AND A SET
// RSA-2048 loads are long enough to be caught while the program computes.
localparam int MEET_LOAD_SLOT = 9;
localparam int MEET_LATE_SLOT = 10;
localparam int MEET_DISABLE_SLOT = 11;

function msl_tb_job rsa_load_job(int slot, msl_tb_rsa_key key, bit [63:0] owner);
  byte_queue_t in_bytes = key.load_bytes();
  bit [63:0] in_addr = host.alloc(0, in_bytes.size());
  msl_tb_job job = new();
  job.desc =
      make_desc(8'h08, key.size, 0, slot, 32'(rng.next()), in_addr, in_bytes.size(), 64'h0, 0);
  job.desc.owner_mask = owner;
  foreach (in_bytes[i]) mem.poke(in_addr + 64'(i), in_bytes[i]);
  return job;
endfunction

// The load has read its key material and computes its constants.
task wait_computing(msl_tb_job job, string what);
  longint start_wait = cycle;
  wait_until_staged(job, what);
  while (mem.reads_open(
      job.desc.in_addr, job.desc.in_addr + 64'(job.desc.in_len)
  ) != 0 && cycle - start_wait < 20_000)
    cycles(1);
  cycles(500);
  if (job.done) msl_tb_report::error($sformatf("%s: KEY_LOAD completed before the set", what));
endtask

// SLOT_STATUS read in the first cycle after a flr_done pulse
task slot_at_done(int f, int slot, bit [15:0] low, string what);
  msl_tb_axil_req reqs[$];
  reqs.push_back(read_req(reg_addr(0, REG_SLOT_STATUS + 4 * slot)));
  send_from(reqs, ep.flr_done_cycle[f] + 1, what);
  check_read(reqs[0], 32'(low), 32'h0000_00F3, $sformatf(
             "%s: SLOT_STATUS[%0d] in the first cycle after flr_done[%0d]", what, slot, f));
endtask

task t_meet_key_load();
  msl_tb_rsa_key key;
  msl_tb_job jobs[$];
  bit [15:0] generation[32];
  string what;
  max_cycles = 2_000_000;
  set_memory_latency();
  start();
  key = rsa_key("rsa2048");
  meets_setup();

  // the PF's own load and an FLR of the PF
  what = "KEY_LOAD of the PF and an FLR of the PF";
  jobs.delete();
  jobs.push_back(victim(rsa_load_job(MEET_LOAD_SLOT, key, 64'h1 | one(MEET_F))));
  host.submit(0, jobs[0]);
  wait_computing(jobs[0], what);
  expect_slot(MEET_LOAD_SLOT, 16'h0002, $sformatf("%s: while loading", what));
  slot_generations(64'h1, generation);
  hold_register_port();
  request_set(64'h1);
  wait_flr_done(64'h1, what);
  slot_at_done(0, MEET_LOAD_SLOT, 16'h0, what);
  release_register_port();
  note_latency(0, what);
  cycles(300);
  check_quiet_after(0, ep.flr_req_cycle[0], what);
  check_after_reset(64'h1, generation, what);
  for (int q = 0; q < 64; q++) sb.qs[q].active = 0;
  meets_setup();
  cycles(2000);
  expect_slot(MEET_LOAD_SLOT, 16'h0, $sformatf("%s: after the dropped job's program length", what));

  // the PF's own load and a falling func_enable of the PF, seen through the
  // FLR of MEET_H in the same set
  what = "KEY_LOAD of the PF and a falling func_enable of the PF";
  jobs.delete();
  jobs.push_back(victim(rsa_load_job(MEET_LOAD_SLOT, key, 64'h1)));
  host.submit(0, jobs[0]);
  wait_computing(jobs[0], what);
  slot_generations(one(MEET_H), generation);
  hold_register_port();
  void'(disable_function(0));
  request_set(one(MEET_H));
  wait_flr_done(one(MEET_H), what);
  slot_at_done(MEET_H, MEET_LOAD_SLOT, 16'h0, what);
  release_register_port();
  note_latency(MEET_H, what);
  cycles(300);
  check_quiet_after(MEET_H, ep.flr_req_cycle[MEET_H], what);
  check_after_reset(one(MEET_H), generation, what);
  host.expect_reg(reg_addr(0, REG_QUEUE_BIND + 4 * 8), 32'h0008_0100, '1, $sformatf(
                  "%s: QUEUE_BIND of a PF queue", what));
  host.expect_reg(qreg_addr(0, 0, REG_CONFIG), 32'h0000_0304, '1, $sformatf(
                  "%s: CONFIG of a PF queue", what));
  thaw_function(0, jobs);
  ep.func_enable[0] = 1;
  cycles(2000);
  expect_slot(MEET_LOAD_SLOT, 16'h0, $sformatf("%s: after the dropped job's program length", what));
  meets_setup();

  // A PF load with MEET_F in its mask meets an FLR of MEET_F. The slot is
  // empty at flr_done, the load runs on and ends KEY_REVOKED, and a P-256
  // load of the PF, rung on queue 8 in the first cycle after flr_done, takes
  // the slot.
  what = "KEY_LOAD for a VF and an FLR of that VF";
  begin
    msl_tb_job revoked[$], reload[$], signs[$];
    msl_tb_job fresh = new();
    msl_tb_axil_req reqs[$];
    bit [255:0] d = random_key();
    bit [63:0] load_addr = host.alloc(0, 32);
    bit [15:0] seen;
    jobs.delete();
    revoked.push_back(rsa_load_job(MEET_LOAD_SLOT, key, 64'h1 | one(MEET_F)));
    revoked[0].allowed.push_back(8'h0D);
    model.load_reserved(MEET_LOAD_SLOT, 64'h1 | one(MEET_F));
    host.submit(0, revoked[0]);
    reload.push_back(fresh);
    reload[0].desc =
        make_desc(8'h08, 8'h00, 0, MEET_LOAD_SLOT, 32'(rng.next()), load_addr, 32, 64'h0, 0);
    reload[0].desc.owner_mask = 64'h1;
    reload[0].allowed.push_back(8'h00);
    reload[0].allowed.push_back(8'h05);
    mem.poke_be(load_addr, d, 32);
    sb.add_secret(d);
    host.put_desc(8, reload[0]);
    wait_computing(revoked[0], what);
    slot_generations(one(MEET_F), generation);
    hold_register_port();
    request_set(one(MEET_F));
    wait_flr_done(one(MEET_F), what);
    reqs.push_back(doorbell_req(8));
    reqs.push_back(read_req(reg_addr(0, REG_SLOT_STATUS + 4 * MEET_LOAD_SLOT)));
    send_from(reqs, ep.flr_done_cycle[MEET_F] + 1, what);
    seen = reqs[1].rdata[15:0];
    if ((seen & 16'h00F3) != 16'h0000 && (seen & 16'h0003) != 16'h0002)
      msl_tb_report::error($sformatf(
                           "%s: SLOT_STATUS[%0d] reads %h just after flr_done[%0d], expected empty or the new load's LOADING",
                           what,
                           MEET_LOAD_SLOT,
                           reqs[1].rdata,
                           MEET_F
                           ));
    release_register_port();
    note_latency(MEET_F, what);
    if (revoked[0].done)
      msl_tb_report::error($sformatf(
                           "%s: the cancelled load ended before the slot was loaded again", what));
    host.wait_jobs(reload, 400_000, $sformatf("%s: the new load", what));
    if (reload[0].done && reload[0].status != 8'h00)
      msl_tb_report::error($sformatf(
                           "%s: a KEY_LOAD onto slot %0d, rung in the cycle after flr_done[%0d] in cycle %0d and fetched in cycle %0d, ended %s while the cancelled load ran on",
                           what,
                           MEET_LOAD_SLOT,
                           MEET_F,
                           ep.flr_done_cycle[MEET_F],
                           reload[0].fetch_cycle,
                           status_name(
                               reload[0].status
                           )
                           ));
    model.zeroize(MEET_LOAD_SLOT);
    model.load_reserved(MEET_LOAD_SLOT, 64'h1);
    model.load_done(MEET_LOAD_SLOT, d, reload[0].done && reload[0].status == 8'h00);
    check_after_reset(one(MEET_F), generation, what);
    cycles(300);
    check_quiet_after(MEET_F, ep.flr_req_cycle[MEET_F], what);
    host.wait_jobs(revoked, 400_000, $sformatf("%s: the cancelled load", what));
    if (revoked[0].done && revoked[0].cpl_cycle > ep.flr_done_cycle[MEET_F])
      msl_tb_report::info($sformatf(
                          "%s: KEY_REVOKED written %0d cycles after flr_done",
                          what,
                          revoked[0].cpl_cycle - ep.flr_done_cycle[MEET_F]
                          ));
    expect_slot(MEET_LOAD_SLOT, model.slot_status_low(MEET_LOAD_SLOT), $sformatf(
                "%s: slot after the new load and the end of the cancelled one", what));

    // once the cancelled load has ended, the slot takes a load in any case
    if (model.slot_state[MEET_LOAD_SLOT] == SLOT_EMPTY) begin
      d = random_key();
      key_load(8, MEET_LOAD_SLOT, d, 64'h1, 8'h00);
      expect_slot(MEET_LOAD_SLOT, 16'h0011, $sformatf(
                  "%s: slot loaded after the cancelled load ended", what));
    end
    meets_setup();
    signs.push_back(sign_job(8, 0, rng.wide256(), MEET_LOAD_SLOT));
    host.submit(8, signs[0]);
    host.wait_jobs(signs, 200_000, $sformatf("%s: sign on the new key", what));
  end

  // a reservation made while the set of MEET_F is in service is served as usual
  what = "KEY_LOAD for a VF decoded while its FLR is in service";
  begin
    msl_tb_job late[$], marker[$];
    bit [255:0] d = random_key();
    completion_in_flight(MEET_F, MEET_HOLD, marker, what);
    slot_generations(one(MEET_F), generation);
    request_set(one(MEET_F));
    cycles(20);
    if (!ep.sets.in_service(MEET_F))
      msl_tb_report::error($sformatf("%s: the set is not in service", what));
    key_load(8, MEET_LATE_SLOT, d, one(MEET_F), 8'h00, 0);
    late.push_back(sb.qs[8].jobs[sb.qs[8].jobs.size()-1]);
    wait_until_fetched(late[0], what);
    if (!ep.sets.in_service(MEET_F))
      msl_tb_report::error($sformatf("%s: the set ended before the load was fetched", what));
    wait_flr_done(one(MEET_F), what);
    note_latency(MEET_F, what);
    host.wait_jobs(late, 50_000, what);
    model.load_done(MEET_LATE_SLOT, d, late[0].done && late[0].status == 8'h00);
    cycles(300);
    check_quiet_after(MEET_F, ep.flr_req_cycle[MEET_F], what);
    clear_slow_memory();
    // The slot was reserved after the set began, so the FLR leaves it. Its
    // owner is kept out of the model while the reset is checked.
    expect_slot(MEET_LATE_SLOT, 16'h0011, $sformatf("%s: slot after flr_done", what));
    model.slot_owner[MEET_LATE_SLOT] = 0;
    check_after_reset(one(MEET_F), generation, what);
    model.slot_owner[MEET_LATE_SLOT] = one(MEET_F);
    meets_setup();
  end

  // a falling func_enable of a VF in the mask neither cancels the load nor
  // clears the slot
  what = "KEY_LOAD for a VF and a falling func_enable of that VF";
  begin
    msl_tb_job load[$], none[$];
    load.push_back(rsa_load_job(MEET_DISABLE_SLOT, key, one(MEET_F)));
    load[0].allowed.push_back(8'h00);
    model.load_reserved(MEET_DISABLE_SLOT, one(MEET_F));
    host.submit(0, load[0]);
    wait_computing(load[0], what);
    slot_generations(one(MEET_H), generation);
    void'(disable_function(MEET_F));
    request_set(one(MEET_H));
    wait_flr_done(one(MEET_H), what);
    note_latency(MEET_H, what);
    expect_slot(MEET_DISABLE_SLOT, 16'h0002, $sformatf("%s: at the end of the set", what));
    host.wait_jobs(load, 400_000, what);
    model.load_done_size(MEET_DISABLE_SLOT, key.size, load[0].done && load[0].status == 8'h00);
    expect_slot(MEET_DISABLE_SLOT, 16'h0051, $sformatf("%s: after the load", what));
    check_after_reset(one(MEET_H), generation, what);
    thaw_function(MEET_F, none);
    ep.func_enable[MEET_F] = 1;
    meets_setup();
  end

  begin
    msl_tb_job after[$];
    submit_control(after, MEET_F, 2);
    submit_control(after, 0, 2);
    host.wait_jobs(after, 50_000, "after the loads");
  end
  $display("MEASURE flr_done worst case with KEY_LOAD in a set: %0d cycles (%s)", set_worst_done,
           set_worst_case);
  write_signatures("meet_key_load");
  drain();
endtask

// THE LONGEST SET
// The worst case of a reset set: every burst at the 300-cycle bound, as
// many reads and writes outstanding as the block issues, the victim's RSA-4096
// result being sent when its FLR arrives, and 31 of the 32 slots holding the
// victim's keys, so the zeroization sweeps the key store. Four RSA-4096 jobs
// start together, the victim's last, and their results are written at the
// bound. Behind them wait an RSA-4096 KEY_LOAD of the PF, whose key material
// is read in many bursts when a context frees, and 16 control jobs of four
// queues whose descriptor reads and completion writes fill the port.
localparam int LONG_VICTIM = 3;
localparam int LONG_OTHER = 9;
localparam int LONG_BOUND = 300;
localparam int LONG_DERIVED = 935;
localparam int LONG_BUDGET = 999;
localparam int LONG_LOAD_SLOT = 31;
localparam int LONG_CONTROL_AT = 0;  // cycles after the victim's first operand read

function int open_at(bit is_write, longint at);
  int count = 0;
  foreach (mem.log[i]) begin
    msl_tb_burst b = mem.log[i];
    if (b.is_write != is_write || b.accept_cycle > at) continue;
    if (b.done_cycle == 0 || b.done_cycle > at) count++;
  end
  return count;
endfunction

// Cycles from AxVALID to the last beat or the response, the most of any burst
// issued from a cycle on. With net set, cycles in which a write waited for
// beats the block had not offered, and in which the block did not take an
// offered read beat, are not counted.
function int slowest_burst(bit is_write, longint from, bit net, output msl_tb_burst slowest);
  int worst = 0;
  slowest = null;
  foreach (mem.log[i]) begin
    msl_tb_burst b = mem.log[i];
    int taken, idle;
    if (b.is_write != is_write || b.done_cycle == 0 || b.shown_cycle < from) continue;
    taken = int'(b.done_cycle - 1 - b.shown_cycle);
    if (net && is_write && b.data_cycle > 0) begin
      idle = int'(b.data_cycle - 1 - b.shown_cycle) - (b.len + 1);
      if (idle > 0) taken -= idle;
    end
    if (net && !is_write) taken -= b.stalled;
    if (taken > worst) begin
      worst   = taken;
      slowest = b;
    end
  end
  return worst;
endfunction

function void report_slowest(longint from);
  msl_tb_burst read_raw, write_raw, read_net, write_net;
  int reads = slowest_burst(0, from, 0, read_raw);
  int writes = slowest_burst(1, from, 0, write_raw);
  int reads_net = slowest_burst(0, from, 1, read_net);
  int writes_net = slowest_burst(1, from, 1, write_net);
  $display(
      "MEASURE longest set: slowest read %0d and write %0d cycles from AxVALID (bound %0d), %0d and %0d without the cycles the block held back",
      reads, writes, LONG_BOUND, reads_net, writes_net);
  if (read_net != null)
    msl_tb_report::info($sformatf(
                        "slowest read %s: valid %0d, accepted %0d, data from %0d, last beat %0d, %0d beats not taken",
                        read_net.describe(),
                        read_net.shown_cycle,
                        read_net.accept_cycle,
                        read_net.ready_cycle,
                        read_net.done_cycle,
                        read_net.stalled
                        ));
endfunction

task t_longest_set();
  msl_tb_rsa_key key, load_key;
  msl_tb_job victims[$], others[$], controls[$], loads[$];
  num_t results[$];
  bit [15:0] generation[32];
  int queues[4] = '{8, 12, 13, 20};
  int trigger = 0;
  int control_at = LONG_CONTROL_AT;
  longint request, first_cycle, bound_from;
  int set_cycles, reads_at, writes_at;
  string what = "longest set";
  void'($value$plusargs("LONGEST_TRIGGER=%d", trigger));
  void'($value$plusargs("LONGEST_CONTROL_AT=%d", control_at));
  max_cycles = 1_000_000;
  start();
  key = rsa_key("rsa4095");
  load_key = rsa_key("rsa4095");
  host.setup_queue(0, 0, 4, 1, 1, 8);
  host.setup_queue(8, 0, 4, 1, 1, 8);
  for (int q = 12; q <= 17; q++) host.setup_queue(q, LONG_OTHER, 4, 1, 1, 8);
  host.setup_queue(20, LONG_VICTIM, 3);
  host.setup_queue(21, LONG_VICTIM, 3);
  for (int s = 0; s < 32; s++) if (s != LONG_LOAD_SLOT) load_slot(s, one(LONG_VICTIM) | 64'h1);
  slot_generations(one(LONG_VICTIM), generation);

  // four jobs start together, the victim's staged last, then one more
  // round that stages into the second contexts
  for (int k = 0; k < 4; k++) begin
    num_t result;
    msl_tb_job job = long_job(queues[k], key, result);
    if (k == 3) begin
      victims.push_back(victim(job));
    end else begin
      others.push_back(job);
      results.push_back(result);
    end
    host.put_desc(queues[k], job);
  end
  foreach (queues[k]) host.ring(queues[k]);
  for (int k = 0; k < 4; k++) begin
    num_t result;
    int q = (k == 3) ? 21 : queues[k];
    msl_tb_job job = long_job(q, key, result);
    if (k == 3) begin
      victims.push_back(victim(job));
    end else begin
      others.push_back(job);
      results.push_back(result);
    end
    host.submit(q, job);
  end
  foreach (victims[i]) wait_until_staged(victims[i], what);

  // the KEY_LOAD waits for a context, then the memory goes to the bound
  loads.push_back(rsa_load_job(LONG_LOAD_SLOT, load_key, 64'h1));
  loads[0].allowed.push_back(8'h00);
  model.load_reserved(LONG_LOAD_SLOT, 64'h1);
  host.submit(0, loads[0]);
  while (cycle < victims[0].first_stage_cycle + 64_000) cycles(100);
  mem.bound  = LONG_BOUND;
  bound_from = cycle;
  // The control jobs are rung so that their completion writes take the
  // write slots just before the victim's result write.
  if (control_at > 0) begin
    while (cycle < victims[0].first_stage_cycle + control_at) cycles(1);
  end else begin
    while (others[0].first_result_cycle < 0 && cycle < bound_from + 20_000) cycles(1);
  end
  for (int q = 14; q <= 17; q++) add_control(controls, q, 4);
  for (int q = 14; q <= 17; q++) host.ring(q);

  // the FLR once the victim's result write is out
  while (victims[0].first_result_cycle < 0 && cycle < bound_from + 20_000) cycles(1);
  if (victims[0].first_result_cycle < 0)
    msl_tb_report::error($sformatf("%s: the victim wrote no result", what));
  cycles(trigger);
  request_set(one(LONG_VICTIM));
  request = cycle + 1;
  first_cycle = request + 1;
  wait_flr_done(one(LONG_VICTIM), what);
  cycles(400);
  $display(
      "MEASURE longest set: the victim's first operand read in cycle %0d, first result write accepted in %0d, FLR sampled in %0d",
      victims[0].first_stage_cycle, victims[0].first_result_cycle, request);
  reads_at   = open_at(0, first_cycle);
  writes_at  = open_at(1, first_cycle);
  set_cycles = int'(ep.flr_done_cycle[LONG_VICTIM] - first_cycle);
  $display(
      "MEASURE longest set: %0d cycles from its first cycle to flr_done (derived %0d, budget %0d), flr_done %0d cycles after flr_req",
      set_cycles, LONG_DERIVED, LONG_BUDGET, ep.flr_latency[LONG_VICTIM]);
  $display(
      "MEASURE longest set: %0d reads and %0d writes outstanding in its first cycle, most outstanding %0d reads and %0d writes",
      reads_at, writes_at, mem.max_rd_seen, mem.max_wr_seen);
  report_slowest(bound_from);
  if (set_cycles > LONG_BUDGET)
    msl_tb_report::error($sformatf(
                         "%s: the set took %0d cycles, budget %0d", what, set_cycles, LONG_BUDGET));
  check_quiet_after(LONG_VICTIM, request, what);
  mem.bound = 0;
  check_after_reset(one(LONG_VICTIM), generation, what);

  // the other jobs complete with their results
  host.wait_jobs(others, 400_000, $sformatf("%s: other functions", what));
  host.wait_jobs(controls, 50_000, $sformatf("%s: control jobs", what));
  host.wait_jobs(loads, 400_000, $sformatf("%s: KEY_LOAD of the PF", what));
  model.load_done_size(LONG_LOAD_SLOT, load_key.size, loads[0].done && loads[0].status == 8'h00);
  expect_slot(LONG_LOAD_SLOT, model.slot_status_low(LONG_LOAD_SLOT), what);
  foreach (others[i]) begin
    byte_queue_t out_bytes;
    if (!others[i].done || others[i].status != 8'h00) continue;
    for (int b = 0; b < 512; b++) out_bytes.push_back(mem.peek(others[i].desc.out_addr + 64'(b)));
    if (get_be(out_bytes, 0, 512) != results[i])
      msl_tb_report::error($sformatf(
                           "%s: RSA_PUBLIC result of %s differs", what, others[i].describe()));
  end
  drain();
endtask
