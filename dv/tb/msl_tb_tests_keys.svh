// KEY SLOTS
task t_keyslot();
  bit [255:0] d3 = random_key();
  bit [255:0] d7 = random_key();
  bit [15:0] gen_before, gen_after;
  msl_tb_job jobs[$];
  msl_tb_job job;
  int taken;
  start();
  host.setup_queue(0, 0, 3, 1, 1, 8);
  host.setup_queue(1, 0, 3, 1, 1, 8);
  host.setup_queue(20, 4, 3);
  host.setup_queue(21, 5, 3);

  // load, then the refused loads
  slot_generation(3, gen_before);
  key_load(0, 3, d3, 64'h11, 8'h00);
  expect_slot(3, 16'h0011, "after KEY_LOAD");
  slot_generation(3, gen_after);
  if (gen_after == gen_before) msl_tb_report::error("GENERATION unchanged by a KEY_LOAD");
  key_load(0, 3, random_key(), 64'h11, 8'h05);
  key_load(0, 5, 256'h0, 64'h1, 8'h07);
  key_load(0, 5, P256_N, 64'h1, 8'h07);
  key_load(0, 5, '1, 64'h1, 8'h07);
  expect_slot(5, 16'h0000, "after refused loads");
  job = host.plain_job(20, make_desc(8'h08, 8'h00, 0, 6, 32'h66, host.alloc(4, 32), 32, 64'h0, 0));
  jobs.push_back(job);
  host.submit(20, job);

  // slot use by owners and others
  begin
    int users[3] = '{20, 21, 0};
    foreach (users[i]) begin
      job = sign_job(users[i], 0, rng.wide256(), 3);
      jobs.push_back(job);
      host.submit(users[i], job);
    end
  end
  host.wait_jobs(jobs, 400_000, "slot owners");

  // zeroize by command
  slot_generation(3, gen_before);
  host.write(reg_addr(0, REG_KEY_CMD), 32'h0000_0103);
  model.zeroize(3);
  wait_key_idle(taken);
  expect_slot(3, 16'h0000, "after ZEROIZE_SLOT");
  slot_generation(3, gen_after);
  if (gen_after != gen_before + 16'd1)
    msl_tb_report::error("GENERATION not incremented by ZEROIZE_SLOT");
  jobs.delete();
  jobs.push_back(sign_job(20, 0, rng.wide256(), 3));
  host.submit(20, jobs[0]);
  host.wait_jobs(jobs, 50_000, "zeroized slot");

  // two loads onto one empty slot
  begin
    msl_tb_job first, second;
    bit [63:0] in_a = host.alloc(0, 32);
    bit [63:0] in_b = host.alloc(0, 32);
    first = new();
    second = new();
    first.desc = make_desc(8'h08, 8'h00, 0, 7, 32'h7001, in_a, 32, 64'h0, 0);
    second.desc = make_desc(8'h08, 8'h00, 0, 7, 32'h7002, in_b, 32, 64'h0, 0);
    first.desc.owner_mask = 64'h21;
    second.desc.owner_mask = 64'h21;
    mem.poke_be(in_a, d7, 32);
    mem.poke_be(in_b, random_key(), 32);
    first.allowed.push_back(8'h00);
    second.allowed.push_back(8'h05);
    host.put_desc(0, first);
    host.put_desc(0, second);
    host.ring(0);
    jobs.delete();
    jobs.push_back(first);
    jobs.push_back(second);
    host.wait_jobs(jobs, 200_000, "two loads");
    if (first.status == 8'h00) model.load_done(7, d7, 1);
    model.slot_owner[7] = 64'h21;
    expect_slot(7, 16'h0011, "after two loads");
  end

  // zeroize during a KEY_LOAD
  mem.add_slow(func_base(0) + 64'h4000_0000, func_base(0) + 64'h8000_0000, 600);
  begin
    msl_tb_job load;
    longint start_wait = cycle;
    key_load(0, 9, random_key(), 64'h1, 8'h0D, 0);
    load = sb.qs[0].jobs[sb.qs[0].jobs.size()-1];
    while (load.first_stage_cycle < 0 && cycle - start_wait < 5000) cycles(2);
    host.expect_reg(reg_addr(0, REG_SLOT_STATUS + 4 * 9), 32'h2, 32'h3,
                    "SLOT_STATUS[9] while loading");
    host.write(reg_addr(0, REG_KEY_CMD), 32'h0000_0109);
    jobs.delete();
    jobs.push_back(load);
    host.wait_jobs(jobs, 200_000, "zeroize during KEY_LOAD");
    expect_slot(9, 16'h0000, "after a cancelled load");
  end

  // FLR of a target function during a KEY_LOAD
  begin
    msl_tb_job load;
    longint start_wait = cycle;
    key_load(0, 10, random_key(), 64'h40, 8'h0D, 0);
    load = sb.qs[0].jobs[sb.qs[0].jobs.size()-1];
    while (load.first_stage_cycle < 0 && cycle - start_wait < 5000) cycles(2);
    ep.request_flr(6);
    jobs.delete();
    jobs.push_back(load);
    host.wait_jobs(jobs, 200_000, "FLR during KEY_LOAD");
    if (ep.flr_pending[6]) msl_tb_report::error("no flr_done[6] during KEY_LOAD");
    expect_slot(10, 16'h0000, "after an FLR during its load");
  end
  mem.slow_rules.delete();

  // zeroize and reload while slot jobs wait behind full contexts
  begin
    msl_tb_job waiting[$];
    msl_tb_job busy[$];
    for (int k = 0; k < 8; k++) begin
      msl_tb_job b = sign_job(k < 4 ? 0 : 1, random_key(), rng.wide256());
      busy.push_back(b);
      host.submit(k < 4 ? 0 : 1, b);
    end
    for (int k = 0; k < 2; k++) begin
      msl_tb_job w = sign_job(21, 0, rng.wide256(), 7);
      // Decode may wait for a context, so a job not yet decoded at the
      // zeroize ends KEY_ACCESS.
      w.allowed.delete();
      w.allowed.push_back(8'h0D);
      w.allowed.push_back(8'h05);
      waiting.push_back(w);
      host.submit(21, w);
    end
    while (!waiting[1].fetched && cycle < max_cycles) cycles(8);
    cycles(100);
    host.write(reg_addr(0, REG_KEY_CMD), 32'h0000_0107);
    model.zeroize(7);
    wait_key_idle(taken);
    key_load(1, 7, random_key(), 64'h1, 8'h00, 0);
    host.wait_jobs(waiting, 1_000_000, "slot jobs waiting");
    foreach (waiting[i])
    msl_tb_report::info(
        $sformatf("slot job waiting at the zeroize ended %s", status_name(waiting[i].status)));
    host.wait_jobs(busy, 1_000_000, "busy contexts");
  end
  drain();
endtask

// P-256 SIGN END TO END
task t_sign();
  msl_tb_job jobs[$];
  int queues[3] = '{2, 17, 40};
  int funcs[3] = '{0, 5, 63};
  bit [255:0] slot_key = random_key();
  bit [255:0] edge_e[$] = '{256'h0, '1, P256_N, 256'h1};
  int crosses[$] = '{13, 32, 47, 1};
  mem.reorder = 1;
  mem.rd_lat_min = 1;
  mem.rd_lat_max = 60;
  mem.wr_lat_min = 1;
  mem.wr_lat_max = 40;
  start();
  host.setup_queue(3, 0, 2);
  foreach (queues[i]) host.setup_queue(queues[i], funcs[i], 3);
  key_load(3, 12, slot_key, (64'h1 << 5) | (64'h1 << 63) | 64'h1, 8'h00);

  foreach (queues[i]) begin
    for (int k = 0; k < 4; k++) begin
      msl_tb_job job;
      if (k == 3) job = sign_job(queues[i], 0, edge_e[i], 12);
      else
        job = sign_job(
            queues[i],
            random_key(),
            (k == 0) ? edge_e[i+1] : rng.wide256(),
            -1,
            crosses[(i+k)%4],
            (k == 1) ? 20 : -1
        );
      jobs.push_back(job);
      host.submit(queues[i], job);
    end
  end
  host.wait_jobs(jobs, 2_000_000, "sign");

  // staging failures take entropy words as the design chooses, so from
  // here on only signature validity is checked
  sb.exact_nonce = 0;
  jobs.delete();
  begin
    bit [255:0] bad[$] = '{256'h0, P256_N, P256_N + 256'd1, '1};
    foreach (bad[k]) begin
      msl_tb_job job = sign_job(queues[k%3], bad[k], rng.wide256());
      jobs.push_back(job);
      host.submit(queues[k%3], job);
    end
  end
  begin
    msl_tb_job rd_err = sign_job(17, random_key(), rng.wide256(), -1, 40);
    msl_tb_job wr_err = sign_job(40, random_key(), rng.wide256());
    mem.add_error(rd_err.desc.in_addr + 64'd40, rd_err.desc.in_addr + 64'd41, 2'b10, 1, 0, -1);
    mem.add_error(wr_err.desc.out_addr, wr_err.desc.out_addr + 64'd64, 2'b11, 0, 1, -1);
    rd_err.allowed.delete();
    rd_err.allowed.push_back(8'h09);
    wr_err.allowed.delete();
    wr_err.allowed.push_back(8'h09);
    jobs.push_back(rd_err);
    jobs.push_back(wr_err);
    host.submit(17, rd_err);
    host.submit(40, wr_err);
    jobs.push_back(sign_job(40, random_key(), rng.wide256()));
    host.submit(40, jobs[jobs.size()-1]);
  end
  host.wait_jobs(jobs, 1_000_000, "sign errors");
  write_signatures("sign");
  drain();
endtask

function void write_signatures(string name);
  int fd = $fopen($sformatf("%s/top_%s_signatures.txt", out_dir, name), "w");
  if (fd == 0) begin
    msl_tb_report::error("cannot write the signature file");
    return;
  end
  foreach (sb.sig_lines[i]) $fdisplay(fd, "%s", sb.sig_lines[i]);
  $fclose(fd);
  msl_tb_report::info($sformatf("%0d signatures written", sb.sig_lines.size()));
endfunction

// CONSTANT TIME
// One job at a time on a quiet block with fixed memory latency, so any
// difference in timing or requests comes from the key, nonce or blinding.
task t_ctime();
  bit [255:0] keys[$];
  bit [63:0] blind[$];
  bit [63:0] seeds[$][5];
  int random_keys = 64;
  longint stage_to_result[$];
  longint doorbell_to_cpl[$];
  string reference;
  bit [63:0] in_addr, out_addr;
  bit [255:0] n_minus_2 = P256_N - 256'd2;
  int nonce_edge;
  void'($value$plusargs("CT_KEYS=%d", random_keys));
  max_cycles = 64'(random_keys + 8) * 400_000;

  // EDGE KEYS
  // The last two keys of the list take the nonce edges k = 1 and k = n - 1.
  // The other key edges run with +CT_EDGES only.
  keys.push_back(256'h1);
  keys.push_back(P256_N - 256'd1);
  if ($test$plusargs("CT_EDGES")) begin
    keys.push_back(P256_N - 256'd2);
    keys.push_back({1'b1, 255'h0});
    keys.push_back({1'b0, {255{1'b1}}});
    keys.push_back(
        256'h5555_5555_5555_5555_5555_5555_5555_5555_5555_5555_5555_5555_5555_5555_5555_5555);
  end
  nonce_edge = keys.size();
  keys.push_back(256'h1);
  keys.push_back(256'h1);
  for (int i = 0; i < random_keys; i++) keys.push_back(random_key());
  foreach (keys[i]) begin
    bit [63:0] w[5];
    for (int k = 0; k < 5; k++) w[k] = rng.next();
    if (i == nonce_edge) w = '{0, 0, 0, 0, 0};
    if (i == nonce_edge + 1)
      w = '{n_minus_2[63:0], n_minus_2[127:64], n_minus_2[191:128], n_minus_2[255:192], 0};
    seeds.push_back(w);
    blind.push_back((i % 3 == 0) ? 64'h0 : (i % 3 == 1) ? '1 : rng.next());
    for (int k = 0; k < 5; k++) ent.words.push_back(w[k]);
    ent.words.push_back(blind[i]);
  end

  start();
  in_addr  = host.alloc(0, 64, 24);
  out_addr = host.alloc(0, 64);
  host.setup_queue(0, 0, 4, 0);
  foreach (keys[i]) begin
    msl_tb_job job = new();
    msl_tb_job jobs[$];
    string requests = "";
    int job_id = -1;
    bit [63:0] sq_slot = sb.qs[0].sq_base + 64'(64 * host.sq_tail[0]);
    bit [63:0] cq_slot = sb.qs[0].cq_base + 64'(16 * host.sq_tail[0]);
    job.desc = make_desc(8'h01, 8'h00, 0, 0, 32'h0C70_0000 + 32'(i), in_addr, 64, out_addr, 64);
    job.is_sign = 1;
    job.e = rng.wide256();
    job.d = keys[i];
    job.allowed.push_back(8'h00);
    void'(msl_ossl_pkg::p256_pubkey(job.d, job.qx, job.qy));
    sb.add_secret(job.d);
    mem.poke_be(in_addr, job.e, 32);
    mem.poke_be(in_addr + 64'd32, job.d, 32);
    mem.fill(out_addr, 64, 8'h00);
    mem.log.delete();
    host.submit(0, job);
    jobs.push_back(job);
    host.wait_jobs(jobs, 400_000, "constant time");
    if (!job.done) break;
    stage_to_result.push_back(job.first_result_cycle - job.first_stage_cycle);
    doorbell_to_cpl.push_back(job.cpl_cycle - job.doorbell_cycle);
    foreach (mem.log[k]) begin
      msl_tb_burst b = mem.log[k];
      string id_text = "Q";
      bit [63:0] addr = b.addr;
      // Descriptor and completion slots move along the rings, and the
      // context, and with it the ID, may differ from job to job.
      if (b.id != 0) begin
        if (job_id < 0) job_id = b.id;
        if (b.id != job_id)
          msl_tb_report::error($sformatf("job %0d uses AXI IDs %0d and %0d", i, job_id, b.id));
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
    if (i == 0) reference = requests;
    else if (requests != reference)
      msl_tb_report::error(
          $sformatf(
          "AXI request sequence of key %0d differs from key 0:\n  %s\n  %s", i, requests, reference
          ));
    msl_tb_report::info($sformatf(
                        "key %0d: operand read to result write %0d cycles, doorbell to completion %0d",
                        i,
                        stage_to_result[i],
                        doorbell_to_cpl[i]
                        ));
  end
  report_spread("first operand read to first result write", stage_to_result);
  report_spread("doorbell to completion", doorbell_to_cpl);
  write_signatures("ctime");
  drain();
endtask

function void report_spread(string what, longint values[$]);
  longint low, high;
  if (values.size() == 0) begin
    msl_tb_report::error($sformatf("%s: no job finished", what));
    return;
  end
  low  = values[0];
  high = values[0];
  foreach (values[i]) begin
    if (values[i] < low) low = values[i];
    if (values[i] > high) high = values[i];
  end
  $display("MEASURE P-256 sign %s: min %0d max %0d spread %0d cycles over %0d jobs", what, low,
           high, high - low, values.size());
  if (high != low) msl_tb_report::error($sformatf("%s varies by %0d cycles", what, high - low));
endfunction

// RANDOM TRAFFIC
task t_random();
  msl_tb_job jobs[$];
  int queues[8] = '{0, 3, 9, 10, 22, 23, 50, 63};
  int funcs[8] = '{0, 0, 2, 2, 11, 11, 40, 40};
  bit [255:0] slot_keys[2];
  int signs = 0;
  int max_signs = 16;
  void'($value$plusargs("SIGNS=%d", max_signs));
  mem.set_backpressure(70, 30);
  mem.reorder = 1;
  mem.rd_lat_min = 1;
  mem.rd_lat_max = 50;
  mem.wr_lat_min = 1;
  mem.wr_lat_max = 50;
  axil.b_ready_pct = 70;
  axil.r_ready_pct = 70;
  axil.valid_delay_max = 3;
  ep.irq_ready_pct = 40;
  ent.gap_pct = 30;
  host.consume_delay_max = 20;
  start();
  foreach (queues[i])
    host.setup_queue(queues[i], funcs[i], int'(rng.range(2, 4)), rng.chance(75), int'(rng.range(1, 3
                     )), int'(rng.range(2, 4)));
  slot_keys[0] = random_key();
  slot_keys[1] = random_key();
  key_load(0, 20, slot_keys[0], 64'h0000_0100_0000_0805, 8'h00);
  key_load(0, 21, slot_keys[1], 64'h0000_0100_0000_0801, 8'h00);
  for (int k = 0; k < 200; k++) begin
    int i = int'(rng.range(0, 7));
    int q = queues[i];
    if (!host.ring_full(q)) begin
      msl_tb_job job;
      if (signs < max_signs && rng.chance(15)) begin
        int slot = rng.chance(40) ? int'(rng.range(20, 21)) : -1;
        job = sign_job(
            q,
            random_key(),
            rng.wide256(),
            slot,
            rng.chance(
                30
            ) ? int'(rng.range(
                1, 63
            )) : -1,
            rng.chance(
                30
            ) ? int'(rng.range(
                1, 63)) : -1
        );
        if (job.allows(8'h00)) signs++;
      end else begin
        job = control_job(q, funcs[i]);
      end
      jobs.push_back(job);
      host.put_desc(q, job);
      if (rng.chance(60)) host.ring(q);
    end
    cycles(int'(rng.range(0, 40)));
  end
  foreach (queues[i]) host.ring(queues[i]);
  host.wait_jobs(jobs, 2_000_000, "random");
  write_signatures("random");
  drain(500);
endtask
