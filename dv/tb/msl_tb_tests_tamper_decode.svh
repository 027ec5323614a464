// TAMPER WHILE A KEY_LOAD WAITS FOR ITS SLOT
// A PF KEY_LOAD onto DECODE_SLOT is rung right after a ZEROIZE_ALL, so it
// passes decode while its slot is still being zeroized and waits for its
// reservation. The sweep after reset ends at slot 0, so slot 31 is cleared
// last and the wait takes most of the zeroization. A tamper pulse of
// DECODE_PULSE cycles, low again before the grant, must end the load TAMPER
// and leave the slot empty, so a sign from the slot ends KEY_ACCESS.
// Every try starts from reset to keep the sweep order.
//
// An inline-key sign is then swept one cycle at a time over its decode, as
// in sign_over_decode below.
localparam int DECODE_QUEUE = 3;
localparam int DECODE_SLOT = 31;
localparam int DECODE_PULSE = 3;
localparam int DECODE_TRIES = 6;
localparam int DECODE_MIN_WAIT = 100;  // cycles from fetch to the first key read
localparam int DECODE_HOLD = 50;
localparam int DECODE_PAST_STAGE = 4;
localparam int DECODE_SIGN_LAST = 200;

// A second start() would time READY from the release before it, because the
// release cycle is recorded one cycle after reset_dut returns. The later
// tries wait that cycle here.
task decode_restart();
  int taken;
  reset_dut(8);
  cycles(1);
  wait_ready(taken);
  if (taken > 1024 + 16)
    msl_tb_report::error($sformatf("READY rose %0d cycles after reset", taken));
endtask

// ZEROIZE_ALL, then the load, with fixed read latency so every try sees the same cycles
task decode_load_after_zeroize(bit first, bit [255:0] d, bit [7:0] expected,
                               output msl_tb_job load);
  if (first) start();
  else decode_restart();
  mem.rd_lat_min = 3;
  mem.rd_lat_max = 3;
  host.setup_queue(DECODE_QUEUE, 0, 3);
  host.write(reg_addr(0, REG_KEY_CMD), 32'h0000_0300);
  key_load(DECODE_QUEUE, DECODE_SLOT, d, 64'h1, expected, 0);
  load = sb.qs[DECODE_QUEUE].jobs[sb.qs[DECODE_QUEUE].jobs.size()-1];
endtask

task t_tamper_decode();
  msl_tb_job load;
  msl_tb_job jobs[$];
  bit [255:0] d = random_key();
  longint fetch_delay, read_delay;
  int first, step;

  // load without tamper, for the cycles of the wait
  decode_load_after_zeroize(1, d, 8'h00, load);
  jobs.push_back(load);
  host.wait_jobs(jobs, 20_000, "KEY_LOAD after ZEROIZE_ALL");
  model.load_done(DECODE_SLOT, d, load.status == 8'h00);
  expect_slot(DECODE_SLOT, 16'h0011, "after a KEY_LOAD that waited for the zeroization");
  fetch_delay = load.fetch_cycle - load.doorbell_cycle;
  read_delay  = load.first_stage_cycle - load.doorbell_cycle;
  msl_tb_report::info($sformatf(
                      "KEY_LOAD after ZEROIZE_ALL: fetched %0d and key read %0d cycles after the doorbell",
                      fetch_delay,
                      read_delay
                      ));
  if (load.fetch_cycle < 0 || read_delay - fetch_delay < DECODE_MIN_WAIT) begin
    msl_tb_report::error("KEY_LOAD after ZEROIZE_ALL: the load did not wait for its slot");
    drain();
    return;
  end

  // pulses spread over the wait, clear of the decode and the grant
  first = int'(fetch_delay) + 30;
  step  = (int'(read_delay) - 30 - first) / (DECODE_TRIES - 1);
  for (int i = 0; i < DECODE_TRIES; i++) begin
    int offset = first + i * step;
    string what = $sformatf("KEY_LOAD with tamper %0d cycles after the doorbell", offset);
    bit [31:0] busy;
    msl_tb_job sign;
    int taken;
    decode_load_after_zeroize(0, random_key(), 8'h0E, load);
    if (cycle - load.doorbell_cycle < offset - 1)
      cycles(offset - int'(cycle - load.doorbell_cycle) - 1);
    ep.tamper = 1;
    cycles(DECODE_PULSE);
    ep.tamper = 0;
    host.read(reg_addr(0, REG_KEY_BUSY), busy);
    jobs.delete();
    jobs.push_back(load);
    host.wait_jobs(jobs, 20_000, what);
    msl_tb_report::info($sformatf(
                        "%s: fetched %0d cycles after the doorbell, KEY_BUSY %0d after the pulse, %s",
                        what,
                        load.fetch_cycle - load.doorbell_cycle,
                        busy[0],
                        status_name(
                            load.status
                        )
                        ));
    if (load.fetch_cycle < 0 || load.fetch_cycle - load.doorbell_cycle > offset)
      msl_tb_report::error($sformatf("%s: the load was not fetched before the pulse", what));
    wait_key_idle(taken);
    expect_slot(DECODE_SLOT, 16'h0000, $sformatf("%s, after the zeroization", what));

    // the key must not sign
    sign = sign_job(DECODE_QUEUE, 0, rng.wide256(), DECODE_SLOT);
    jobs.delete();
    jobs.push_back(sign);
    host.submit(DECODE_QUEUE, sign);
    host.wait_jobs(jobs, 200_000, $sformatf("%s, sign from the slot", what));
  end

  // sign over its decode
  begin
    int past_stage = 0;
    int rises = 0;
    int first_staged = -1;
    decode_restart();
    host.setup_queue(DECODE_QUEUE, 0, 3);
    for (int k = 0; past_stage < DECODE_PAST_STAGE && k <= DECODE_SIGN_LAST; k++) begin
      bit staged;
      sign_over_decode(k, staged);
      if (staged && first_staged < 0) first_staged = k;
      if (staged) past_stage++;
      rises++;
    end
    msl_tb_report::info($sformatf(
                        "sign over its decode: %0d rises, the first operand read by the rise from k = %0d",
                        rises,
                        first_staged
                        ));
    if (past_stage < DECODE_PAST_STAGE)
      msl_tb_report::error($sformatf(
                           "sign over its decode: no staging within %0d cycles", DECODE_SIGN_LAST));
  end
  drain();
endtask

// SIGN OVER ITS DECODE
// Tamper rises k + 1 cycles after the descriptor read is accepted and is held
// DECODE_HOLD cycles. The fetch decision came before, so the job is in flight
// at the rise. It must end TAMPER, and no write to its result buffer may be
// first valid at or after the rise. The rise is placed from the fetch and not
// from the doorbell because a sign fetched before it runs under tamper, and
// the scoreboard cannot tell which entropy words such a job takes.
task sign_over_decode(int k, output bit staged);
  msl_tb_job job = sign_job(DECODE_QUEUE, random_key(), rng.wide256());
  msl_tb_job jobs[$];
  longint rise;
  longint rung;
  string what;
  staged = 0;
  job.allowed.delete();
  job.allowed.push_back(8'h0E);
  host.submit(DECODE_QUEUE, job);
  rung = cycle;
  while (!job.fetched && cycle - rung < 1000) cycles(1);
  if (!job.fetched) begin
    msl_tb_report::error("sign over its decode: not fetched");
    return;
  end
  if (cycle - job.fetch_cycle < k) cycles(k - int'(cycle - job.fetch_cycle));
  ep.tamper = 1;
  rise = cycle + 1;
  what = $sformatf("sign with tamper %0d cycles after its fetch", rise - job.fetch_cycle);
  cycles(DECODE_HOLD);
  ep.tamper = 0;
  jobs.push_back(job);
  host.wait_jobs(jobs, 200_000, what);
  cycles(20);

  staged = (job.first_stage_cycle >= 0) && (job.first_stage_cycle <= rise);
  if (job.done && job.status != 8'h0E)
    msl_tb_report::error(
        $sformatf("%s: completed %s, where the rule says TAMPER", what, status_name(job.status)));
  foreach (mem.log[i]) begin
    msl_tb_burst burst = mem.log[i];
    bit [63:0] burst_end = burst.addr + 64'((burst.len + 1) * 16);
    if (burst.is_write && burst.shown_cycle >= rise && burst.addr < job.desc.out_addr + 64'd64 &&
        burst_end > job.desc.out_addr)
      msl_tb_report::error($sformatf(
                           "%s: result write %s first valid %0d cycles after the rise",
                           what,
                           burst.describe(),
                           burst.shown_cycle - rise
                           ));
  end
endtask
