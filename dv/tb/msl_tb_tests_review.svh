// DESIGN REVIEW CASES AT THE PORTS

// A job from a sweep case with its own buffers, submitted by the caller
function msl_tb_job case_job(int q, bit [7:0] opcode, bit [7:0] size, msl_tb_ct_case c,
                             int in_cross = -1, int out_cross = -1);
  int f = sb.qs[q].func;
  int out_len = msl_tb_model::out_len(opcode, size);
  bit [63:0] in_addr = host.alloc(f, c.in_bytes.size(), in_cross);
  bit [63:0] out_addr = host.alloc(f, out_len, out_cross);
  msl_tb_job job = new();
  job.desc = make_desc(
      opcode,
      size,
      c.slot >= 0,
      (c.slot >= 0) ? c.slot : 0,
      32'(rng.next()),
      in_addr,
      c.in_bytes.size(),
      out_addr,
      out_len
  );
  foreach (c.in_bytes[b]) mem.poke(in_addr + 64'(b), c.in_bytes[b]);
  mem.fill(out_addr, out_len, 8'h5A);
  job.allowed.push_back(model.decode(job.desc, f));
  return job;
endfunction

function void check_case_result(msl_tb_job job, msl_tb_ct_case c);
  int wrong = 0;
  if (!job.done || job.status != 8'h00) return;
  foreach (c.expected[b]) if (mem.peek(job.desc.out_addr + 64'(b)) != c.expected[b]) wrong++;
  if (wrong > 0)
    msl_tb_report::error(
        $sformatf(
        "%s (%s): %0d of %0d result bytes differ", c.name, job.describe(), wrong, c.expected.size()
        ));
endfunction

// OPERANDS ACROSS 4 KIB UNDER REORDERED RESPONSES
// Eight jobs of four opcodes stage at once from four functions, every input
// buffer crosses a page, and the memory returns read bursts of different IDs
// in random order. Every read of one job's input must use one ID, and every
// result must be exact. +CROSS_PAGE_ROUNDS=1 gives each queue its first job
// only, one round of the engines instead of two.
task t_cross_page();
  int queues[4] = '{1, 12, 30, 45};
  int funcs[4] = '{0, 2, 7, 20};
  int crosses[6] = '{8, 16, 24, 40, 100, 260};
  bit [7:0] opcodes[4] = '{8'h07, 8'h04, 8'h05, 8'h03};
  bit [7:0] sizes[4] = '{8'd4, 8'd0, 8'd3, 8'd0};
  msl_tb_ct_case cases[4][$];
  msl_tb_job jobs[$];
  msl_tb_ct_case job_cases[$];
  msl_tb_rsa_key keys[$];
  int reordered = 0;
  bit [3:0] ids_seen[$];
  int rounds = 2;
  void'($value$plusargs("CROSS_PAGE_ROUNDS=%d", rounds));
  if (rounds < 1 || rounds > 2) begin
    msl_tb_report::error($sformatf("+CROSS_PAGE_ROUNDS=%0d, the test has 1 or 2", rounds));
    rounds = 2;
  end
  mem.reorder = 1;
  mem.rd_lat_min = 1;
  mem.rd_lat_max = 80;
  mem.wr_lat_min = 1;
  mem.wr_lat_max = 40;
  ct_random_keys = 2;
  ct_all_edges = 0;
  keys.push_back(rsa_key("rsa2048"));
  keys.push_back(rsa_key("rsa2047"));
  ct_rsa_public_cases(keys, cases[0]);
  ct_ecdh_cases(CURVE_P256, cases[1]);
  ct_x25519_cases(cases[2]);
  ct_keygen_cases(CURVE_P256, cases[3]);
  start();
  foreach (queues[i]) host.setup_queue(queues[i], funcs[i], 3);
  mem.log.delete();

  for (int k = 0; k < rounds; k++) begin
    foreach (queues[i]) begin
      msl_tb_ct_case c = cases[i][k];
      int cross_at = crosses[(i+k)%6];
      msl_tb_job job;
      while (cross_at >= c.in_bytes.size() - 1) cross_at = cross_at / 2;
      job = case_job(queues[i], opcodes[i], sizes[i], c, cross_at);
      if (job.allowed[0] != 8'h00)
        msl_tb_report::error(
            $sformatf(
            "%s: the model refuses the descriptor with %s", c.name, status_name(job.allowed[0])));
      jobs.push_back(job);
      job_cases.push_back(c);
      host.put_desc(queues[i], job);
    end
  end
  foreach (queues[i]) host.ring(queues[i]);
  host.wait_jobs(jobs, 2_000_000, "jobs across 4 KiB");
  foreach (jobs[j]) check_case_result(jobs[j], job_cases[j]);

  // one ID per job's input reads
  foreach (jobs[j]) begin
    bit [63:0] lo = jobs[j].desc.in_addr;
    bit [63:0] hi = lo + 64'(jobs[j].desc.in_len);
    int id = -1;
    int bursts = 0;
    foreach (mem.log[k]) begin
      msl_tb_burst b = mem.log[k];
      if (b.is_write || b.addr >= hi || b.addr + 64'((b.len + 1) * 16) <= lo) continue;
      bursts++;
      if (id < 0) id = b.id;
      else if (b.id != id)
        msl_tb_report::error(
            $sformatf("%s reads its input under AXI IDs %0d and %0d", jobs[j].describe(), id, b.id
            ));
    end
    if (bursts < 2)
      msl_tb_report::error(
          $sformatf("%s read its page-crossing input in %0d bursts", jobs[j].describe(), bursts));
    if (id >= 0) begin
      bit seen = 0;
      foreach (ids_seen[k]) if (ids_seen[k] == 4'(id)) seen = 1;
      if (!seen) ids_seen.push_back(4'(id));
    end
  end

  // the memory must have returned a later burst of another ID first
  foreach (mem.log[a]) begin
    foreach (mem.log[b]) begin
      if (!mem.log[a].is_write && !mem.log[b].is_write && mem.log[a].seq < mem.log[b].seq &&
          mem.log[a].id != mem.log[b].id && mem.log[b].done_cycle < mem.log[a].done_cycle)
        reordered++;
    end
  end
  $display(
      "MEASURE jobs across 4 KiB: %0d jobs, %0d staging IDs, %0d read pairs returned out of order",
      jobs.size(), ids_seen.size(), reordered);
  if (ids_seen.size() < 2)
    msl_tb_report::error("every job staged under one ID, nothing to reorder");
  if (reordered == 0) msl_tb_report::error("no read burst returned ahead of an earlier one");
  drain();
endtask

// LONG JOBS AT THE HEAD OF A QUEUE
// RSA-4096 public jobs, each followed in its queue by short jobs that end at
// decode, beside P-256 signs from two other functions. The short jobs finish
// long before the RSA job ahead of them and wait in the job table for their
// completion slot, while the signs must still run and complete. The full test
// has three RSA jobs in each of two queues and four signs in each of two more,
// and +BESIDE_RSA and +BESIDE_SIGNS give fewer.
task t_long_beside();
  int rsa_queues[2] = '{2, 5};
  int sign_queues[2] = '{20, 33};
  int sign_funcs[2] = '{4, 9};
  int rsa_per_queue = 3;
  int signs_per_queue = 4;
  msl_tb_job jobs[$];
  msl_tb_job rsa_jobs[$];
  msl_tb_job sign_jobs[$];
  msl_tb_ct_case rsa_cases[$];
  msl_tb_rsa_key keys[$];
  longint first_doorbell, last_rsa = 0, last_sign = 0;
  void'($value$plusargs("BESIDE_RSA=%d", rsa_per_queue));
  void'($value$plusargs("BESIDE_SIGNS=%d", signs_per_queue));
  if (rsa_per_queue < 1 || rsa_per_queue > 3 || signs_per_queue < 1 || signs_per_queue > 4) begin
    msl_tb_report::error($sformatf(
                         "+BESIDE_RSA=%0d +BESIDE_SIGNS=%0d, the test takes 1 to 3 and 1 to 4",
                         rsa_per_queue,
                         signs_per_queue
                         ));
    rsa_per_queue = 3;
    signs_per_queue = 4;
  end
  mem.reorder = 1;
  mem.rd_lat_min = 2;
  mem.rd_lat_max = 30;
  ct_random_keys = 2;
  ct_all_edges = 0;
  keys.push_back(rsa_key("rsa4095"));
  ct_rsa_public_cases(keys, rsa_cases);
  start();
  host.setup_queue(rsa_queues[0], 1, 4);
  host.setup_queue(rsa_queues[1], 1, 4);
  foreach (sign_queues[i]) host.setup_queue(sign_queues[i], sign_funcs[i], 3);

  // queue 2: RSA, three short jobs, RSA, three short jobs, ...; queue 5: RSA only
  for (int k = 0; k < rsa_per_queue; k++) begin
    msl_tb_job job = case_job(rsa_queues[0], 8'h07, 8'd6, rsa_cases[k], 40);
    rsa_jobs.push_back(job);
    host.put_desc(rsa_queues[0], job);
    for (int s = 0; s < 3; s++) begin
      msl_tb_job short_job = host.plain_job(rsa_queues[0], decode_error_desc(1, 32'(rng.next())));
      jobs.push_back(short_job);
      host.put_desc(rsa_queues[0], short_job);
    end
  end
  for (int k = rsa_per_queue; k < rsa_cases.size() && k < 2 * rsa_per_queue; k++) begin
    msl_tb_job job = case_job(rsa_queues[1], 8'h07, 8'd6, rsa_cases[k]);
    rsa_jobs.push_back(job);
    host.put_desc(rsa_queues[1], job);
  end
  foreach (sign_queues[i]) begin
    for (int k = 0; k < signs_per_queue; k++) begin
      msl_tb_job job = sign_job(sign_queues[i], random_key(), rng.wide256());
      sign_jobs.push_back(job);
      host.put_desc(sign_queues[i], job);
    end
  end
  first_doorbell = cycle;
  host.ring(rsa_queues[0]);
  host.ring(rsa_queues[1]);
  foreach (sign_queues[i]) host.ring(sign_queues[i]);
  foreach (rsa_jobs[i]) jobs.push_back(rsa_jobs[i]);
  foreach (sign_jobs[i]) jobs.push_back(sign_jobs[i]);
  host.wait_jobs(jobs, 3_000_000, "RSA-4096 beside P-256 signs");

  foreach (rsa_jobs[i]) begin
    check_case_result(rsa_jobs[i], rsa_cases[i]);
    if (rsa_jobs[i].cpl_cycle > last_rsa) last_rsa = rsa_jobs[i].cpl_cycle;
  end
  foreach (sign_jobs[i]) if (sign_jobs[i].cpl_cycle > last_sign) last_sign = sign_jobs[i].cpl_cycle;
  $display(
      "MEASURE RSA-4096 public beside P-256 signs: %0d RSA jobs done by %0d cycles after the doorbells, %0d signs by %0d",
      rsa_jobs.size(), last_rsa - first_doorbell, sign_jobs.size(), last_sign - first_doorbell);
  if (last_sign > last_rsa)
    msl_tb_report::error(
        $sformatf(
        "the last P-256 sign completed %0d cycles after the last RSA-4096 job", last_sign - last_rsa
        ));
  drain();
endtask

// VERIFY CASES OF A CURVE'S EDGE FILE
function bit verify_edge_row(int curve, string row, output num_t e, output num_t r, output num_t s,
                             output num_t qx, output num_t qy);
  string file = $sformatf(
      "dv/tests/cases/p%0d_verify_edges.txt",
      (curve == CURVE_P256) ? 256 : (curve == CURVE_P384) ? 384 : 521
  );
  int fd = $fopen(file, "r");
  string line;
  string name;
  bit found = 0;
  if (fd == 0) begin
    msl_tb_report::error($sformatf("cannot read %s", file));
    return 0;
  end
  while (!found && $fgets(
      line, fd
  ) > 0) begin
    if (line.len() < 2 || line[0] == "#") continue;
    if ($sscanf(line, "%s %h %h %h %h %h", name, e, r, s, qx, qy) == 6 && name == row) found = 1;
  end
  $fclose(fd);
  if (!found) msl_tb_report::error($sformatf("no case %s in %s", row, file));
  return found;
endfunction
