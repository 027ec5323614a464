// RULES AT THE PORTS
localparam int PORTS_QUEUE = 2;
localparam bit [7:0] UNDEFINED_OPCODE = 8'hC3;

task wait_register_port_idle();
  while (axil.cur != null || axil.pending.size() > 0) cycles(1);
endtask

// A job that ends INVALID_OPCODE at decode
function msl_tb_job undefined_job(int q);
  msl_pkg::desc_t desc = make_desc(
      UNDEFINED_OPCODE, 8'h00, 0, 0, 32'(rng.next()), host.alloc(0, 64), 64, host.alloc(0, 64), 64
  );
  return host.plain_job(q, desc);
endfunction

function msl_tb_burst logged_burst(bit is_write, bit [3:0] id, longint accept_cycle);
  foreach (mem.log[i])
  if (mem.log[i].is_write == is_write && mem.log[i].id == id && mem.log[i].accept_cycle == accept_cycle)
    return mem.log[i];
  return null;
endfunction

// CFG_IGNORED ON A DISABLED IDLE QUEUE
// After reset the queue holds LOG2_SIZE 0, so a refused size equal to it must
// still set CFG_IGNORED, and IRQ_ENABLE alone takes effect.
task t_cfg_ignored_idle();
  bit [31:0] values[$] = '{
      32'h0000_0200,
      32'h0000_0000,
      32'h0000_0001,
      32'h0000_020D,
      32'h0000_000F
  };
  start();
  foreach (values[i]) begin
    string what = $sformatf("CONFIG %h to a disabled IDLE queue", values[i]);
    host.write(qreg_addr(0, PORTS_QUEUE, REG_CONFIG), values[i]);
    host.expect_reg(qreg_addr(0, PORTS_QUEUE, REG_STATUS), 32'h0005_0000, 32'h001F_0000, what);
    host.expect_reg(qreg_addr(0, PORTS_QUEUE, REG_CONFIG), values[i] & (32'h1 << CFG_IRQ_ENABLE),
                    '1, $sformatf("%s, CONFIG read back", what));
    host.write(qreg_addr(0, PORTS_QUEUE, REG_STATUS), 32'h1 << ST_CFG_IGNORED);
    host.expect_reg(qreg_addr(0, PORTS_QUEUE, REG_STATUS), 32'h0001_0000, 32'h001F_0000, $sformatf(
                    "%s, CFG_IGNORED cleared", what));
  end
  drain();
endtask

// VALID AND READY OUTPUTS WHEN RESET FALLS
// Each case leaves one output waiting on its partner, then drives rst_n low
// and lets the partner accept in the same cycle. The port monitor of the
// environment checks every cycle of the reset.
task t_reset_valid_held();
  string kinds[$] = '{"AR", "AW", "W", "entropy", "irq", "AXI-Lite R", "AXI-Lite B"};
  foreach (kinds[k]) begin
    string kind = kinds[k];
    msl_tb_job job;
    msl_tb_axil_req req;
    longint start_wait;
    bit reached = 0;
    int errors_before;
    start();
    host.setup_queue(PORTS_QUEUE, 0, 3);
    case (kind)
      "AR": mem.ar_ready_pct = 0;
      "AW": mem.aw_ready_pct = 0;
      "W": mem.w_ready_pct = 0;
      "entropy": begin
        cycles(100);
        ent.gap_pct = 100;
      end
      "irq": ep.irq_ready_pct = 0;
      "AXI-Lite R": axil.r_ready_pct = 0;
      default: axil.b_ready_pct = 0;
    endcase

    if (kind == "entropy") job = sign_job(PORTS_QUEUE, random_key(), rng.wide256());
    else job = undefined_job(PORTS_QUEUE);
    job.cpl_rule = msl_tb_job::CPL_OPTIONAL;
    if (kind == "AXI-Lite R" || kind == "AXI-Lite B") begin
      req = (kind == "AXI-Lite R") ? read_req(reg_addr(0, REG_BLOCK_ID)) :
          write_req(qreg_addr(0, PORTS_QUEUE, REG_CQ_HEAD), 32'h0);
      wait_register_port_idle();
      axil.push(req);
    end else begin
      host.submit(PORTS_QUEUE, job);
    end

    start_wait = cycle;
    while (!reached && cycle - start_wait < 20_000) begin
      case (kind)
        "AR": reached = vif.m_axi_arvalid;
        "AW": reached = vif.m_axi_awvalid;
        "W": reached = vif.m_axi_wvalid;
        "entropy": reached = vif.entropy_ready && !vif.entropy_valid && ent.consumed.size() > 0;
        "irq": reached = vif.irq_valid;
        "AXI-Lite R": reached = vif.s_axil_rvalid;
        default: reached = vif.s_axil_bvalid;
      endcase
      if (!reached) cycles(1);
    end

    // the partner accepts from the first cycle of the reset
    mem.ar_ready_pct = 100;
    mem.aw_ready_pct = 100;
    mem.w_ready_pct = 100;
    ent.gap_pct = 0;
    ep.irq_ready_pct = 100;
    axil.r_ready_pct = 100;
    axil.b_ready_pct = 100;
    if (!reached) begin
      msl_tb_report::error($sformatf("reset with %s held: the output never waited", kind));
      continue;
    end
    errors_before = reset_port_errors;
    reset_dut(4);
    msl_tb_report::info($sformatf(
                        "reset with %s held: %0d cycles of rst_n low with an output high",
                        kind,
                        reset_port_errors - errors_before
                        ));
  end
  start();
  host.setup_queue(PORTS_QUEUE, 0, 3);
  begin
    msl_tb_job jobs[$];
    submit_control(jobs, PORTS_QUEUE, 4);
    host.wait_jobs(jobs, 20_000, "after the resets");
  end
  drain();
endtask

// RESULT-WRITE ERRORS ANSWERED EARLY
// Every write burst is answered in the cycle after its last beat, so the
// error of an early result burst comes back while later ones are still
// being sent. Each job must end DMA_ERROR.
function msl_tb_job error_job(int q, bit [7:0] opcode, bit [7:0] size, byte_queue_t in_bytes,
                              bit [63:0] out_addr, bit [63:0] error_lo, bit [63:0] error_hi);
  bit [63:0] in_addr = host.alloc(0, in_bytes.size());
  int out_len = msl_tb_model::out_len(opcode, size);
  msl_tb_job job = new();
  job.desc =
      make_desc(opcode, size, 0, 0, 32'(rng.next()), in_addr, in_bytes.size(), out_addr, out_len);
  foreach (in_bytes[i]) mem.poke(in_addr + 64'(i), in_bytes[i]);
  mem.fill(out_addr, out_len, 8'h5A);
  if (model.decode(job.desc, 0) != 8'h00)
    msl_tb_report::error($sformatf("the model refuses %s", job.describe()));
  job.allowed.push_back(8'h09);
  mem.add_error(error_lo, error_hi, 2'b10, 0, 1, 1);
  return job;
endfunction

// The erroneous burst must have been answered before the job's last result
// beat was taken, else the case tests nothing.
function void check_early(msl_tb_job job, bit [63:0] error_lo, string what);
  msl_tb_burst failed = null;
  longint last_beat = -1;
  foreach (mem.log[i]) begin
    msl_tb_burst b = mem.log[i];
    if (!b.is_write || b.id == 0 || b.addr >= job.desc.out_addr + 64'(job.desc.out_len) ||
        b.addr + 64'((b.len + 1) * 16) <= job.desc.out_addr)
      continue;
    if (b.resp != 2'b00 && b.addr <= error_lo && b.addr + 64'((b.len + 1) * 16) > error_lo)
      failed = b;
    if (b.data_cycle > last_beat) last_beat = b.data_cycle;
  end
  if (failed == null) begin
    msl_tb_report::error($sformatf("%s: no result burst got the error", what));
    return;
  end
  msl_tb_report::info($sformatf(
                      "%s: %s answered SLVERR in cycle %0d, last result beat in %0d, %s",
                      what,
                      failed.describe(),
                      failed.done_cycle,
                      last_beat,
                      status_name(
                          job.status
                      )
                      ));
  if (failed.done_cycle >= last_beat)
    msl_tb_report::error(
        $sformatf("%s: the error came after the last result beat, so it was not early", what));
endfunction

task t_result_error();
  msl_tb_job jobs[$];
  string names[$];
  bit [63:0] error_at[$];
  msl_tb_rsa_key key;
  mem.wr_lat_min = 0;
  mem.wr_lat_max = 0;
  start();
  key = rsa_key("rsa2048");
  for (int q = 0; q < 3; q++) host.setup_queue(q, 0, 3);

  // P-256 keygen, SLVERR on the Qx burst and OKAY on Qy
  begin
    byte_queue_t in_bytes;
    bit [63:0] out_addr = host.alloc(0, 64, 4096 - 256);
    num_t d = random_below(ec_order(CURVE_P256));
    put_be(in_bytes, d, 32);
    secret_num(d, 32);
    jobs.push_back(error_job(0, 8'h03, 8'h00, in_bytes, out_addr, out_addr, out_addr + 64'd32));
    names.push_back("P-256 keygen, error on Qx");
    error_at.push_back(out_addr);
  end

  // RSA-2048 public, its one field split at a 4 KiB boundary and the first
  // part answered with SLVERR
  begin
    byte_queue_t in_bytes;
    bit [63:0] out_addr = host.alloc(0, 256, 128);
    put_be(in_bytes, key.n, 256);
    put_be(in_bytes, num_t'(key.e), 4);
    put_be(in_bytes, random_below(key.n), 256);
    jobs.push_back(error_job(1, 8'h07, 8'h04, in_bytes, out_addr, out_addr, out_addr + 64'd128));
    names.push_back("RSA-2048 public, field split at 4 KiB, error on its first part");
    error_at.push_back(out_addr);
  end

  // P-256 keygen, Qy split at a 4 KiB boundary and its first part answered
  // with SLVERR
  begin
    byte_queue_t in_bytes;
    bit [63:0] out_addr = host.alloc(0, 64, 48);
    num_t d = random_below(ec_order(CURVE_P256));
    put_be(in_bytes, d, 32);
    secret_num(d, 32);
    jobs.push_back(error_job(
                   2, 8'h03, 8'h00, in_bytes, out_addr, out_addr + 64'd32, out_addr + 64'd48));
    names.push_back("P-256 keygen, Qy split at 4 KiB, error on its first part");
    error_at.push_back(out_addr + 64'd32);
  end

  foreach (jobs[i]) host.submit(i, jobs[i]);
  host.wait_jobs(jobs, 400_000, "result-write errors");
  foreach (jobs[i]) if (jobs[i].done) check_early(jobs[i], error_at[i], names[i]);
  drain();
endtask

// RSA_PUBLIC MODULI
// A modulus that is even or whose top word at the job's size is zero is
// refused at staging with INVALID_INPUT, in the same cycles and with the same
// requests for every such value. The moduli from 2^1984 + 1 down go last,
// because a run can stop on an assertion there.
task t_rsa_public_modulus();
  msl_tb_rsa_key key;
  num_t moduli[$];
  string names[$];
  bit [63:0] in_addr;
  bit [63:0] out_addr;
  string reference;
  longint reference_cycles = -1;
  num_t one_bit = 1;
  if (!$test$plusargs("MAX_CYCLES")) max_cycles = 1_000_000;
  start();
  host.setup_queue(PORTS_QUEUE, 0, 4, 0);
  key = rsa_key("rsa2048");
  in_addr = host.alloc(0, 516, 24);
  out_addr = host.alloc(0, 256);

  moduli.push_back((one_bit << 1982) + 1);
  names.push_back("2^1982 + 1");
  moduli.push_back((one_bit << 1024) + 1);
  names.push_back("2^1024 + 1");
  moduli.push_back((one_bit << 1983) + 1);
  names.push_back("2^1983 + 1");
  moduli.push_back((one_bit << 2047) + 2);
  names.push_back("2^2047 + 2");
  moduli.push_back((one_bit << 2048) - 2);
  names.push_back("2^2048 - 2");
  moduli.push_back(key.n);
  names.push_back("the RSA-2048 test key");
  moduli.push_back((one_bit << 2047) + 1);
  names.push_back("2^2047 + 1");
  moduli.push_back((one_bit << 2048) - 1);
  names.push_back("2^2048 - 1");
  moduli.push_back((one_bit << 1984) + 1);
  names.push_back("2^1984 + 1");
  moduli.push_back((one_bit << 63) + 1);
  names.push_back("2^63 + 1");
  moduli.push_back(1);
  names.push_back("1");

  foreach (moduli[i]) begin
    num_t n = moduli[i];
    num_t m = (n < 2) ? 0 : random_below(n);
    bit [31:0] e = 32'd65537;
    bit [7:0] outcome = msl_tb_model::rsa_public_status(8'd4, n, e, m);
    byte_queue_t in_bytes;
    msl_tb_job job = new();
    msl_tb_job jobs[$];
    bit [63:0] sq_slot = sb.qs[PORTS_QUEUE].sq_base + 64'(64 * host.sq_tail[PORTS_QUEUE]);
    bit [63:0] cq_slot = sb.qs[PORTS_QUEUE].cq_base + 64'(16 * host.sq_tail[PORTS_QUEUE]);
    string what = $sformatf("RSA-2048 public, N = %s", names[i]);
    put_be(in_bytes, n, 256);
    put_be(in_bytes, num_t'(e), 4);
    put_be(in_bytes, m, 256);
    job.desc = make_desc(8'h07, 8'h04, 0, 0, 32'h0B0C_0000 + 32'(i), in_addr, 516, out_addr, 256);
    foreach (in_bytes[b]) mem.poke(in_addr + 64'(b), in_bytes[b]);
    mem.fill(out_addr, 256, 8'h5A);
    job.allowed.push_back(outcome);
    mem.log.delete();
    host.submit(PORTS_QUEUE, job);
    jobs.push_back(job);
    host.wait_jobs(jobs, 200_000, what);
    if (!job.done) continue;
    msl_tb_report::info($sformatf(
                        "%s: %s, first operand read to completion %0d cycles",
                        what,
                        status_name(
                            job.status
                        ),
                        job.cpl_aw_cycle - job.first_stage_cycle
                        ));

    if (outcome == 8'h00) begin
      byte_queue_t expected;
      int wrong = 0;
      put_be(expected, ref_mod_exp(m, num_t'(e), n), 256);
      foreach (expected[b]) if (mem.peek(out_addr + 64'(b)) != expected[b]) wrong++;
      if (job.status == 8'h00 && wrong > 0)
        msl_tb_report::error($sformatf(
                             "%s: %0d of 256 result bytes differ from m^e mod N", what, wrong));
    end else begin
      string  requests = ct_requests(i, sq_slot, cq_slot);
      longint taken = job.cpl_aw_cycle - job.first_stage_cycle;
      if (job.first_result_cycle >= 0)
        msl_tb_report::error($sformatf("%s: refused but wrote its output buffer", what));
      if (reference == "") begin
        reference = requests;
        reference_cycles = taken;
      end else begin
        if (taken != reference_cycles)
          msl_tb_report::error($sformatf(
                               "%s: refused in %0d cycles from the first operand read, the first refusal took %0d",
                               what,
                               taken,
                               reference_cycles
                               ));
        if (requests != reference)
          msl_tb_report::error($sformatf(
                               "%s: AXI request sequence differs from the first refusal:\n  %s\n  %s",
                               what,
                               requests,
                               reference
                               ));
      end
    end
  end
  drain();
endtask

// TAMPER RISE SWEPT OVER A JOB
// Tamper rises n cycles after the doorbell's write response (n = 0 raises it
// before the doorbell is sent), is held 50 cycles, and falls before the next
// job. The status follows the rule at the ports. A fetch decision lies
// between the cycle after the doorbell's response and the first valid cycle
// of the descriptor read, and between those two either status may come.
localparam int TAMPER_HOLD = 50;
localparam int TAMPER_PASSES = 2;
localparam int TAMPER_SIGN_STEP = 15;
localparam int TAMPER_SIGN_LAST = 300;

int tamper_must = 0;
int keep_must = 0;
int tamper_either = 0;

// Returns whether tamper rose after the completion's W beat went valid
task tamper_rise(bit sign, int n, string what, output bit past_end);
  msl_tb_job job;
  msl_tb_job jobs[$];
  msl_tb_axil_req doorbell;
  msl_tb_burst fetch, cpl;
  longint rise, response, shown_aw, shown_w;
  bit [7:0] own = sign ? 8'h00 : 8'h01;
  past_end = 0;
  if (sign) job = sign_job(PORTS_QUEUE, random_key(), rng.wide256());
  else job = undefined_job(PORTS_QUEUE);
  job.allowed.push_back(8'h0E);
  host.put_desc(PORTS_QUEUE, job);
  wait_register_port_idle();
  if (n == 0) begin
    ep.tamper = 1;
    rise = cycle + 1;
    cycles(1);
  end
  doorbell = doorbell_req(PORTS_QUEUE);
  axil.push(doorbell);
  while (!(axil.cur == doorbell && axil.b_fire) && !doorbell.done) cycles(1);
  response = cycle;
  if (n > 0) begin
    cycles(n - 1);
    ep.tamper = 1;
    rise = cycle + 1;
  end
  cycles(TAMPER_HOLD);
  ep.tamper = 0;
  jobs.push_back(job);
  host.wait_jobs(jobs, 200_000, what);
  cycles(20);
  if (!job.done) return;

  fetch = logged_burst(0, 4'd0, job.fetch_cycle);
  cpl   = logged_burst(1, 4'd0, job.cpl_aw_cycle);
  if (fetch == null || cpl == null || cpl.shown.size() == 0) begin
    msl_tb_report::error($sformatf("%s: descriptor read or completion write not in the log", what));
    return;
  end
  shown_aw = cpl.shown_cycle;
  shown_w  = cpl.shown[0];
  msl_tb_report::info($sformatf(
                      "%s: %s, doorbell answered in cycle %0d, descriptor read valid in %0d, tamper first sampled in %0d, completion AW and W first valid in %0d and %0d",
                      what,
                      status_name(
                          job.status
                      ),
                      response,
                      fetch.shown_cycle,
                      rise,
                      shown_aw,
                      shown_w
                      ));
  if (rise <= response || shown_w < rise) begin
    keep_must++;
    if (job.status != own)
      msl_tb_report::error($sformatf(
                           "%s: completed %s, where the rule keeps %s",
                           what,
                           status_name(
                               job.status
                           ),
                           status_name(
                               own
                           )
                           ));
  end else if (fetch.shown_cycle <= rise && shown_aw >= rise) begin
    tamper_must++;
    if (job.status != 8'h0E)
      msl_tb_report::error(
          $sformatf("%s: completed %s, where the rule says TAMPER", what, status_name(job.status)));
  end else begin
    tamper_either++;
  end
  past_end = (rise > shown_w);
endtask

// An undefined opcode ends at decode, so its whole life is swept one cycle at
// a time. A P-256 sign is swept at a coarser step over its fetch, staging and
// the start of its program, where an abort ends it quickly.
task t_tamper_sweep();
  mem.rd_lat_min   = 3;
  mem.rd_lat_max   = 3;
  mem.aw_ready_pct = 50;
  mem.w_ready_pct  = 50;
  sb.nonce_search  = 1;
  start();
  host.setup_queue(PORTS_QUEUE, 0, 3);
  for (int pass = 0; pass < TAMPER_PASSES; pass++) begin
    int past_end = 0;
    for (int n = 0; past_end < 3 && n < 400; n++) begin
      bit after;
      tamper_rise(0, n, $sformatf(
                  "undefined opcode, tamper %0d cycles after the doorbell, pass %0d", n, pass),
                  after);
      if (after) past_end++;
    end
  end
  msl_tb_report::info($sformatf(
                      "undefined opcode: %0d completions had to say TAMPER, %0d had to keep their status, %0d could say either",
                      tamper_must,
                      keep_must,
                      tamper_either
                      ));
  if (tamper_must == 0 || keep_must == 0)
    msl_tb_report::error("undefined opcode: the rises did not span the job's life");

  tamper_must = 0;
  keep_must = 0;
  tamper_either = 0;
  for (int n = TAMPER_SIGN_STEP; n <= TAMPER_SIGN_LAST; n += TAMPER_SIGN_STEP) begin
    bit after;
    tamper_rise(1, n, $sformatf("P-256 sign, tamper %0d cycles after the doorbell", n), after);
  end
  msl_tb_report::info($sformatf(
                      "P-256 sign: %0d completions had to say TAMPER, %0d had to keep their status, %0d could say either",
                      tamper_must,
                      keep_must,
                      tamper_either
                      ));
  if (tamper_must == 0)
    msl_tb_report::error("P-256 sign: no rise came while the job was in flight");
  drain();
endtask

// FLR SETS BESIDE A VF'S LONG JOB
// VF SETS_VF has an RSA_PUBLIC running with quick jobs behind it in ring
// order. FLRs of four other VFs in consecutive cycles make two sets, and the
// next quick job is fetched close to the end of the second set, at a
// different offset in each round.
localparam int SETS_VF = 5;
localparam int SETS_QUEUE = 5;
localparam int SETS_ROUNDS = 9;

// The doorbell goes out lead cycles before the first of the four FLRs, or
// after it when lead is negative.
task flr_four_and_ring(int lead, output longint first_request);
  int first = (lead > 0) ? -lead : 0;
  int last = (-lead > 3) ? -lead : 3;
  for (int t = first; t <= last; t++) begin
    if (t == -lead) axil.push(doorbell_req(SETS_QUEUE));
    if (t == 0) first_request = cycle + 1;
    if (t >= 0 && t < 4) ep.request_flr(1 + t);
    cycles(1);
  end
endtask

task flr_four(output longint first_request);
  first_request = cycle + 1;
  for (int f = 1; f <= 4; f++) begin
    ep.request_flr(f);
    cycles(1);
  end
endtask

task t_flr_sets_behind();
  msl_tb_rsa_key key;
  msl_tb_job rsa;
  msl_tb_job quick[$];
  longint first_request, set_end, fetch_delay;
  int set_length;
  int sets_before;
  byte_queue_t in_bytes;
  byte_queue_t expected;
  num_t m;
  start();
  key = rsa_key("rsa2048");
  host.setup_queue(SETS_QUEUE, SETS_VF, 5, 1, 1, 15);

  // set length and fetch delay, measured alone
  sets_before = ep.sets.set_count;
  flr_four(first_request);
  wait_flr_done(64'h1E, "FLRs of four VFs alone");
  set_end = 0;
  for (int f = 1; f <= 4; f++) if (ep.flr_done_cycle[f] > set_end) set_end = ep.flr_done_cycle[f];
  set_length = int'(set_end - first_request);
  if (ep.sets.set_count - sets_before != 2)
    msl_tb_report::error(
        $sformatf(
        "four FLRs in four cycles made %0d sets, expected 2", ep.sets.set_count - sets_before));
  begin
    msl_tb_job probe[$];
    msl_tb_axil_req doorbell;
    probe.push_back(host.plain_job(SETS_QUEUE, decode_error_desc(SETS_VF, 32'(rng.next()))));
    host.put_desc(SETS_QUEUE, probe[0]);
    wait_register_port_idle();
    doorbell = doorbell_req(SETS_QUEUE);
    axil.push(doorbell);
    host.wait_jobs(probe, 20_000, "fetch delay");
    fetch_delay = probe[0].fetch_cycle - doorbell.start_cycle;
  end
  msl_tb_report::info($sformatf(
                      "two sets end %0d cycles after the first FLR, a doorbell is fetched %0d cycles after it is sent",
                      set_length,
                      fetch_delay
                      ));

  // the long job and the first quick one
  m = random_below(key.n);
  put_be(in_bytes, key.n, 256);
  put_be(in_bytes, num_t'(key.e), 4);
  put_be(in_bytes, m, 256);
  put_be(expected, ref_mod_exp(m, num_t'(key.e), key.n), 256);
  ops_batch();
  run_op(rsa, SETS_QUEUE, 8'h07, 8'h04, -1, in_bytes, 8'h00, expected, "RSA-2048 public of the VF");
  quick.push_back(host.plain_job(SETS_QUEUE, decode_error_desc(SETS_VF, 32'(rng.next()))));
  host.submit(SETS_QUEUE, quick[0]);

  // each round fetches one quick job near the end of the second set
  for (int round = 0; round < SETS_ROUNDS; round++) begin
    int offset = 4 * round - 16;
    msl_tb_job job = host.plain_job(SETS_QUEUE, decode_error_desc(SETS_VF, 32'(rng.next())));
    host.put_desc(SETS_QUEUE, job);
    quick.push_back(job);
    wait_register_port_idle();
    flr_four_and_ring(fetch_delay - set_length - offset, first_request);
    wait_flr_done(64'h1E, $sformatf("round %0d", round));
    set_end = 0;
    for (int f = 1; f <= 4; f++) if (ep.flr_done_cycle[f] > set_end) set_end = ep.flr_done_cycle[f];
    wait_until_fetched(job, $sformatf("round %0d", round));
    msl_tb_report::info($sformatf(
                        "round %0d: quick job fetched %0d cycles from the end of the second set, RSA job %s",
                        round,
                        job.fetch_cycle - set_end,
                        rsa.done ? "done" : "running"
                        ));
    cycles(100);
  end
  host.wait_jobs(quick, 200_000, "quick jobs behind the RSA job");
  ops_wait();
  drain();
endtask
