// FIRST ACCESS AFTER RESET
// Requests are queued during reset so the first goes out in the cycle after
// rst_n rises, and each must be accepted without a wait.
task t_first_access();
  msl_tb_axil_req reqs[$];
  bit [31:0] expected[$];
  bit [31:0] mask[$];
  msl_tb_axil_req req;
  int taken;

  for (int round = 0; round < 3; round++) begin
    reqs.delete();
    expected.delete();
    mask.delete();
    req = new();
    req.addr = (round == 1) ? reg_addr(0, REG_FUNC_CAP + 4 * 9) :
        reg_addr(round * 20, REG_BLOCK_ID);
    reqs.push_back(req);
    expected.push_back((round == 1) ? 32'd16 : BLOCK_ID_VALUE);
    mask.push_back('1);
    req = new();
    req.is_write = 1;
    req.addr = reg_addr(0, REG_FUNC_CAP + 4 * 5);
    req.data = 32'd7;
    reqs.push_back(req);
    expected.push_back(0);
    mask.push_back(0);
    req = new();
    req.addr = reg_addr(0, REG_QUEUE_BIND + 4 * 3);
    reqs.push_back(req);
    expected.push_back(32'h0004_0100);
    mask.push_back('1);
    req = new();
    req.addr = qreg_addr(0, 3, REG_STATUS);
    reqs.push_back(req);
    expected.push_back(32'h0001_0000);
    mask.push_back('1);
    req = new();
    req.addr = reg_addr(0, REG_FUNC_CAP + 4 * 5);
    reqs.push_back(req);
    expected.push_back(32'd7);
    mask.push_back('1);
    reset_dut(int'(rng.range(2, 30)), reqs);
    while (!reqs[reqs.size()-1].done) cycles(1);
    if (reqs[0].accept_cycle != release_cycle + 2)
      msl_tb_report::error($sformatf(
                           "first access after reset accepted %0d cycles late",
                           reqs[0].accept_cycle - release_cycle - 2
                           ));
    foreach (reqs[i]) begin
      if (reqs[i].aborted) msl_tb_report::error($sformatf("access %0d after reset aborted", i));
      else if (!reqs[i].is_write && (reqs[i].rdata & mask[i]) != (expected[i] & mask[i]))
        msl_tb_report::error($sformatf(
                             "access %0d after reset: %h reads %h, expected %h",
                             i,
                             reqs[i].addr,
                             reqs[i].rdata,
                             expected[i]
                             ));
    end
    wait_ready(taken);
    msl_tb_report::info($sformatf("READY %0d cycles after reset", taken));
    if (taken > 1024 + 16)
      msl_tb_report::error($sformatf("READY rose %0d cycles after reset", taken));
  end
endtask

// REGISTER MAP AND ACCESS RULES
task t_regs();
  bit [31:0] value;
  bit [15:0] gen_before[32];
  bit [15:0] gen_after;
  int taken;
  int pages[$] = '{0, 1, 37, 63};
  start();

  // identification and status
  foreach (pages[i]) begin
    host.expect_reg(reg_addr(pages[i], REG_BLOCK_ID), BLOCK_ID_VALUE, '1, "BLOCK_ID");
    host.expect_reg(reg_addr(pages[i], REG_BLOCK_STATUS), 32'h5, 32'h7, "BLOCK_STATUS");
  end
  ep.func_enable[37] = 0;
  cycles(2);
  host.expect_reg(reg_addr(37, REG_BLOCK_STATUS), 32'h1, 32'h7,
                  "BLOCK_STATUS with function disabled");
  host.expect_reg(reg_addr(1, REG_BLOCK_STATUS), 32'h5, 32'h7, "BLOCK_STATUS of another function");
  ep.func_enable[37] = 1;
  cycles(2);
  host.expect_reg(reg_addr(37, REG_BLOCK_STATUS), 32'h5, 32'h7,
                  "BLOCK_STATUS with function enabled");

  // reset values of the PF registers and queue blocks
  for (int q = 0; q < 64; q++)
    host.expect_reg(reg_addr(0, REG_QUEUE_BIND + 4 * q), 32'h0004_0100, '1, $sformatf(
                    "QUEUE_BIND[%0d] reset", q));
  for (int f = 0; f < 64; f++)
    host.expect_reg(reg_addr(0, REG_FUNC_CAP + 4 * f), 32'd16, '1, $sformatf(
                    "FUNC_CAP[%0d] reset", f));
  host.expect_reg(reg_addr(0, REG_KEY_BUSY), 0, '1, "KEY_BUSY after the scrub");
  for (int s = 0; s < 32; s++) begin
    host.expect_reg(reg_addr(0, REG_SLOT_STATUS + 4 * s), 0, 32'h0000_FFFF, $sformatf(
                    "SLOT_STATUS[%0d] reset", s));
  end
  for (int q = 0; q < 64; q += 9) begin
    for (int off = 0; off < 32; off += 4)
    host.expect_reg(qreg_addr(0, q, off), (off == REG_STATUS) ? 32'h0001_0000 : 32'h0, '1,
                    $sformatf("queue %0d offset %0h reset", q, off));
  end

  // field widths
  host.write(qreg_addr(0, 4, REG_SQ_BASE_LO), '1);
  host.expect_reg(qreg_addr(0, 4, REG_SQ_BASE_LO), 32'hFFFF_FFC0, '1, "SQ_BASE_LO alignment");
  host.write(qreg_addr(0, 4, REG_SQ_BASE_HI), '1);
  host.expect_reg(qreg_addr(0, 4, REG_SQ_BASE_HI), '1, '1, "SQ_BASE_HI");
  host.write(qreg_addr(0, 4, REG_CQ_BASE_LO), '1);
  host.expect_reg(qreg_addr(0, 4, REG_CQ_BASE_LO), 32'hFFFF_FFF0, '1, "CQ_BASE_LO alignment");
  host.write(qreg_addr(0, 4, REG_CQ_BASE_HI), 32'h1234_5678);
  host.expect_reg(qreg_addr(0, 4, REG_CQ_BASE_HI), 32'h1234_5678, '1, "CQ_BASE_HI");
  host.write(qreg_addr(0, 4, REG_CONFIG), 32'hFFFF_F0F4);
  host.expect_reg(qreg_addr(0, 4, REG_CONFIG), 32'h0000_0004, '1, "CONFIG fields");
  host.write(qreg_addr(0, 4, REG_CONFIG), 32'h0000_0205);
  host.expect_reg(qreg_addr(0, 4, REG_CONFIG), 32'h0000_0205, '1, "CONFIG with IRQ_ENABLE");
  host.write(reg_addr(0, REG_FUNC_CAP + 4 * 8), '1);
  host.expect_reg(reg_addr(0, REG_FUNC_CAP + 4 * 8), 32'h1F, '1, "FUNC_CAP field");
  host.write(reg_addr(0, REG_FUNC_CAP + 4 * 8), 32'd16);
  host.write(reg_addr(0, REG_QUEUE_BIND + 4 * 4), 32'hFFFF_FFC0);
  host.expect_reg(reg_addr(0, REG_QUEUE_BIND + 4 * 4), 32'h000F_FF00, '1, "QUEUE_BIND fields");
  host.write(reg_addr(0, REG_QUEUE_BIND + 4 * 4), 32'h0004_0100);

  // LOG2_SIZE outside 2..12 is not taken, and the write is then treated
  // like one to an enabled queue
  host.write(qreg_addr(0, 4, REG_CONFIG), 32'h0000_000D);
  host.expect_reg(qreg_addr(0, 4, REG_CONFIG), 32'h5, 32'hF, "CONFIG with LOG2_SIZE 13");
  host.expect_reg(qreg_addr(0, 4, REG_STATUS), 32'h0005_0000, 32'h001F_0000,
                  "CFG_IGNORED after LOG2_SIZE 13");
  host.write(qreg_addr(0, 4, REG_STATUS), 32'h0004_0000);
  host.write(qreg_addr(0, 4, REG_CONFIG), 32'h0000_0001);
  host.expect_reg(qreg_addr(0, 4, REG_CONFIG), 32'h5, 32'hF, "CONFIG with LOG2_SIZE 1");
  host.write(qreg_addr(0, 4, REG_STATUS), 32'h0004_0000);

  // doorbells, range and reset by an accepted CONFIG write
  host.write(qreg_addr(0, 4, REG_SQ_TAIL), 32'd31);
  host.expect_reg(qreg_addr(0, 4, REG_SQ_TAIL), 32'd31, '1, "SQ_TAIL");
  host.write(qreg_addr(0, 4, REG_CQ_HEAD), 32'd17);
  host.expect_reg(qreg_addr(0, 4, REG_CQ_HEAD), 32'd17, '1, "CQ_HEAD");
  host.expect_reg(qreg_addr(0, 4, REG_STATUS), 32'h0001_0000, '1, "STATUS before a doorbell error");
  host.write(qreg_addr(0, 4, REG_SQ_TAIL), 32'd32);
  host.expect_reg(qreg_addr(0, 4, REG_SQ_TAIL), 32'd31, '1, "SQ_TAIL beyond the ring");
  host.expect_reg(qreg_addr(0, 4, REG_STATUS), 32'h000B_0000, 32'h001F_0000,
                  "STATUS after a doorbell error");
  host.write(qreg_addr(0, 4, REG_CQ_HEAD), 32'hFFF);
  host.expect_reg(qreg_addr(0, 4, REG_CQ_HEAD), 32'd17, '1, "CQ_HEAD beyond the ring");
  host.write(qreg_addr(0, 4, REG_STATUS), '1);
  host.expect_reg(qreg_addr(0, 4, REG_STATUS), 32'h000B_0000, 32'h001F_0000,
                  "STATUS is not cleared by a write");
  host.write(qreg_addr(0, 4, REG_CONFIG), 32'h0000_0003);
  host.expect_reg(qreg_addr(0, 4, REG_STATUS), 32'h0001_0000, '1,
                  "STATUS after an accepted CONFIG write");
  host.expect_reg(qreg_addr(0, 4, REG_SQ_TAIL), 0, '1, "SQ_TAIL after an accepted CONFIG write");
  host.expect_reg(qreg_addr(0, 4, REG_CQ_HEAD), 0, '1, "CQ_HEAD after an accepted CONFIG write");

  // writes ignored while enabled, CFG_IGNORED and its clearing
  host.write(qreg_addr(0, 4, REG_SQ_BASE_LO), 32'h0000_1000);
  host.write(qreg_addr(0, 4, REG_CONFIG), 32'h0000_0103);
  host.expect_reg(qreg_addr(0, 4, REG_CONFIG), 32'h0000_0103, '1, "CONFIG enabled");
  host.write(qreg_addr(0, 4, REG_CONFIG), 32'h0000_0303);
  host.expect_reg(qreg_addr(0, 4, REG_STATUS), 32'h0001_0000, 32'h001F_0000,
                  "no CFG_IGNORED for an equal size");
  host.write(qreg_addr(0, 4, REG_SQ_BASE_LO), 32'h0000_2000);
  host.expect_reg(qreg_addr(0, 4, REG_SQ_BASE_LO), 32'h0000_1000, '1,
                  "SQ_BASE_LO written while enabled");
  host.expect_reg(qreg_addr(0, 4, REG_STATUS), 32'h0005_0000, 32'h001F_0000,
                  "CFG_IGNORED after a base write");
  host.write(qreg_addr(0, 4, REG_STATUS), 32'h0004_0000);
  host.expect_reg(qreg_addr(0, 4, REG_STATUS), 32'h0001_0000, 32'h001F_0000, "CFG_IGNORED cleared");
  host.write(qreg_addr(0, 4, REG_CONFIG), 32'h0000_0106);
  host.expect_reg(qreg_addr(0, 4, REG_CONFIG), 32'h0000_0103, '1,
                  "CONFIG size written while enabled");
  host.expect_reg(qreg_addr(0, 4, REG_STATUS), 32'h0005_0000, 32'h001F_0000,
                  "CFG_IGNORED after a size write");
  host.write(qreg_addr(0, 4, REG_STATUS), 32'h0004_0000);
  host.write(reg_addr(0, REG_QUEUE_BIND + 4 * 4), 32'h0003_0205);
  host.expect_reg(reg_addr(0, REG_QUEUE_BIND + 4 * 4), 32'h0003_0200, '1,
                  "QUEUE_BIND written while enabled");
  host.expect_reg(qreg_addr(0, 4, REG_STATUS), 32'h0005_0000, 32'h001F_0000,
                  "CFG_IGNORED after a rebind");
  host.write(qreg_addr(0, 4, REG_STATUS), 32'h0004_0000);
  host.write(qreg_addr(0, 4, REG_CONFIG), 32'h0000_0003);
  host.expect_reg(qreg_addr(0, 4, REG_CONFIG), 32'h0000_0003, '1, "CONFIG disabled");
  host.expect_reg(qreg_addr(0, 4, REG_STATUS), 32'h0001_0000, 32'h001F_0000,
                  "STATUS after disabling");

  // write strobes and the low address bits
  host.write(qreg_addr(0, 4, REG_SQ_BASE_HI), 32'h0, 4'h3);
  host.expect_reg(qreg_addr(0, 4, REG_SQ_BASE_HI), '1, '1, "SQ_BASE_HI after a partial write");
  host.write(qreg_addr(0, 4, REG_SQ_BASE_HI) | 18'd2, 32'hCAFE_0001);
  host.expect_reg(qreg_addr(0, 4, REG_SQ_BASE_HI) | 18'd1, 32'hCAFE_0001, '1,
                  "SQ_BASE_HI by unaligned address");

  // unlisted offsets and PF-only registers in VF pages
  foreach (pages[i]) begin
    int offsets[$] = '{'hA08, 'hA40, 'hB00, 'hC00, 'hEFC, 'hF08, 'hFFC};
    foreach (offsets[k]) begin
      host.write(reg_addr(pages[i], offsets[k]), '1);
      host.expect_reg(reg_addr(pages[i], offsets[k]), 0, '1, "unlisted offset");
    end
  end
  host.expect_reg(reg_addr(0, REG_KEY_CMD), 0, '1, "KEY_CMD reads zero");
  host.expect_reg(reg_addr(5, REG_QUEUE_BIND), 0, '1, "QUEUE_BIND in a VF page");
  host.expect_reg(reg_addr(5, REG_FUNC_CAP + 8), 0, '1, "FUNC_CAP in a VF page");
  host.write(reg_addr(5, REG_FUNC_CAP + 8), 32'd3);
  host.expect_reg(reg_addr(0, REG_FUNC_CAP + 8), 32'd16, '1, "FUNC_CAP written from a VF page");
  host.write(reg_addr(5, REG_QUEUE_BIND + 4 * 6), 32'h0001_0105);
  host.expect_reg(reg_addr(0, REG_QUEUE_BIND + 4 * 6), 32'h0004_0100, '1,
                  "QUEUE_BIND written from a VF page");

  // queue blocks live only in the page of the bound function
  host.write(qreg_addr(0, 7, REG_CQ_BASE_HI), 32'hABCD_0000);
  host.expect_reg(qreg_addr(3, 7, REG_CQ_BASE_HI), 0, '1, "queue block in a foreign page");
  host.write(qreg_addr(3, 7, REG_CQ_BASE_HI), 32'h1111_1111);
  host.expect_reg(qreg_addr(0, 7, REG_CQ_BASE_HI), 32'hABCD_0000, '1,
                  "queue block written from a foreign page");
  host.write(reg_addr(0, REG_QUEUE_BIND + 4 * 7), 32'h0004_0103);
  host.expect_reg(reg_addr(0, REG_QUEUE_BIND + 4 * 7), 32'h0004_0103, '1,
                  "QUEUE_BIND rebind while idle");
  host.expect_reg(qreg_addr(3, 7, REG_CQ_BASE_HI), 32'hABCD_0000, '1,
                  "queue block in its new page");
  host.expect_reg(qreg_addr(0, 7, REG_CQ_BASE_HI), 0, '1, "queue block in its old page");
  host.write(qreg_addr(3, 7, REG_CQ_BASE_HI), 32'h2222_2222);
  host.expect_reg(qreg_addr(3, 7, REG_CQ_BASE_HI), 32'h2222_2222, '1,
                  "queue block written in its new page");
  host.write(reg_addr(0, REG_QUEUE_BIND + 4 * 7), 32'h0004_0100);

  // key commands, generations and the zeroization bound
  for (int s = 0; s < 32; s++) slot_generation(s, gen_before[s]);
  host.write(reg_addr(5, REG_KEY_CMD), 32'h0000_0103);
  cycles(600);
  slot_generation(3, gen_after);
  if (gen_after != gen_before[3]) msl_tb_report::error("KEY_CMD from a VF page zeroized a slot");
  host.write(reg_addr(0, REG_KEY_CMD), 32'h0000_0103);
  wait_key_idle(taken);
  msl_tb_report::info($sformatf("slot zeroization seen done %0d cycles after KEY_CMD", taken));
  slot_generation(3, gen_after);
  if (gen_after != gen_before[3] + 16'd1)
    msl_tb_report::error(
        $sformatf("GENERATION of slot 3 went %0d -> %0d on a zeroize", gen_before[3], gen_after));
  gen_before[3] = gen_after;
  host.write(reg_addr(0, REG_KEY_CMD), 32'h0000_0200);
  wait_key_idle(taken);
  msl_tb_report::info($sformatf("ZEROIZE_ALL seen done %0d cycles after KEY_CMD", taken));
  if (taken > 512 + 16) msl_tb_report::error($sformatf("ZEROIZE_ALL took %0d cycles", taken));
  for (int s = 0; s < 32; s++) begin
    slot_generation(s, gen_after);
    if (gen_after != gen_before[s] + 16'd1)
      msl_tb_report::error(
          $sformatf(
          "GENERATION of slot %0d went %0d -> %0d on ZEROIZE_ALL", s, gen_before[s], gen_after));
  end

  // tamper level
  ep.tamper = 1;
  cycles(4);
  host.expect_reg(reg_addr(2, REG_BLOCK_STATUS), 32'h2, 32'h2, "BLOCK_STATUS.TAMPER high");
  ep.tamper = 0;
  cycles(4);
  host.expect_reg(reg_addr(2, REG_BLOCK_STATUS), 32'h0, 32'h2, "BLOCK_STATUS.TAMPER low");
  drain(50);
endtask

// DECODE ERRORS AND UNSUPPORTED PAIRS
task t_decode();
  int queues[3] = '{0, 5, 9};
  int funcs[3] = '{0, 3, 63};
  msl_tb_job jobs[$];
  mem.reorder = 1;
  mem.rd_lat_min = 2;
  mem.rd_lat_max = 40;
  start();
  foreach (queues[i]) host.setup_queue(queues[i], funcs[i], 4);

  foreach (queues[i]) begin
    int q = queues[i];
    int f = funcs[i];
    msl_pkg::desc_t base = make_desc(
        8'h01,
        8'h00,
        0,
        0,
        32'hA000_0000 | 32'(q << 8),
        host.alloc(
            f, 64
        ),
        64,
        host.alloc(
            f, 64
        ),
        64
    );
    msl_pkg::desc_t list[$];
    msl_pkg::desc_t desc;
    // opcode
    desc = base;
    desc.opcode = 8'h00;
    list.push_back(desc);
    desc = base;
    desc.opcode = 8'h09;
    list.push_back(desc);
    desc = base;
    desc.opcode = 8'hFF;
    desc.flags_rsvd = 7'h7F;
    desc.size = 8'h44;
    list.push_back(desc);
    // reserved fields
    desc = base;
    desc.flags_rsvd = 7'h01;
    list.push_back(desc);
    desc = base;
    desc.slot_rsvd = 3'h4;
    list.push_back(desc);
    desc = base;
    desc.reserved_hi[7:0] = 8'h01;
    list.push_back(desc);
    desc = base;
    desc.reserved_hi[191:184] = 8'h80;
    list.push_back(desc);
    desc = base;
    desc.owner_mask = 64'h1;
    list.push_back(desc);
    desc = base;
    desc.slot = 5'd3;
    list.push_back(desc);
    desc = base;
    desc.opcode = 8'h08;
    desc.key_in_slot = 1;
    desc.in_len = 32;
    desc.out_len = 0;
    list.push_back(desc);
    desc = base;
    desc.flags_rsvd = 7'h40;
    desc.size = 8'h07;
    desc.in_len = 1;
    list.push_back(desc);
    // sizes
    desc = base;
    desc.size = 8'h03;
    list.push_back(desc);
    desc = base;
    desc.size = 8'h07;
    list.push_back(desc);
    desc = base;
    desc.opcode = 8'h05;
    desc.size = 8'h00;
    list.push_back(desc);
    desc = base;
    desc.opcode = 8'h07;
    desc.size = 8'h02;
    desc.in_len = 5;
    list.push_back(desc);
    desc = base;
    desc.opcode = 8'h08;
    desc.size = 8'h07;
    desc.in_len = 32;
    desc.out_len = 0;
    list.push_back(desc);
    // every pair without a program
    for (int op = 1; op <= 8; op++) begin
      for (int size = 0; size <= 6; size++) begin
        if (msl_tb_model::size_valid(
                8'(op), 8'(size)
            ) && !((op == 1 || op == 8) && size == 0)) begin
          desc = base;
          desc.opcode = 8'(op);
          desc.size = 8'(size);
          desc.in_len = 32'(rng.range(0, 2000));
          desc.out_len = 32'(rng.range(0, 2000));
          if (op == 6) begin
            desc.key_in_slot = 1;
            desc.slot = 5'd9;
          end
          if (op == 8) desc.owner_mask = 64'h8000_0000_0000_0001;
          list.push_back(desc);
        end
      end
    end
    // permission, lengths, key access
    desc = base;
    desc.opcode = 8'h08;
    desc.slot = 5'd2;
    desc.in_len = 7;
    desc.out_len = 9;
    list.push_back(desc);
    desc = base;
    desc.in_len = 63;
    list.push_back(desc);
    desc = base;
    desc.in_len = 65;
    list.push_back(desc);
    desc = base;
    desc.in_len = 32;
    list.push_back(desc);
    desc = base;
    desc.out_len = 63;
    list.push_back(desc);
    desc = base;
    desc.out_len = 0;
    list.push_back(desc);
    desc = base;
    desc.key_in_slot = 1;
    desc.slot = 5'd4;
    desc.in_len = 64;
    list.push_back(desc);
    desc = base;
    desc.key_in_slot = 1;
    desc.slot = 5'd4;
    desc.in_len = 32;
    list.push_back(desc);
    desc = base;
    desc.key_in_slot = 1;
    desc.slot = 5'd31;
    desc.in_len = 32;
    list.push_back(desc);
    if (f == 0) begin
      desc = base;
      desc.opcode = 8'h08;
      desc.in_len = 33;
      desc.out_len = 0;
      list.push_back(desc);
      desc = base;
      desc.opcode = 8'h08;
      desc.in_len = 32;
      desc.out_len = 64;
      list.push_back(desc);
    end
    foreach (list[k]) begin
      msl_tb_job job;
      list[k].tag = 32'hA000_0000 | 32'(q << 8) | 32'(k);
      job = host.plain_job(q, list[k]);
      if (job.allowed[0] == 8'h00)
        msl_tb_report::error($sformatf("decode list entry %0d passes decode", k));
      jobs.push_back(job);
      host.submit(q, job);
    end
  end
  host.wait_jobs(jobs, 100_000, "decode");
  foreach (mem.log[i]) begin
    if (mem.log[i].id != 0)
      msl_tb_report::error(
          $sformatf(
          "operand or result access by a job that failed decode: %s", mem.log[i].describe()));
  end
  drain();
endtask

// RING ORDER, PHASE AND A FULL COMPLETION RING
task t_rings();
  msl_tb_job jobs[$];
  int sizes[4] = '{2, 2, 3, 4};
  int queues[4] = '{1, 2, 30, 63};
  int funcs[4] = '{0, 7, 7, 12};
  mem.reorder = 1;
  mem.rd_lat_min = 1;
  mem.rd_lat_max = 30;
  mem.wr_lat_min = 1;
  mem.wr_lat_max = 20;
  host.consume_delay_max = 30;
  start();
  foreach (queues[i]) host.setup_queue(queues[i], funcs[i], sizes[i], 1, int'(rng.range(1, 3)));

  // fill the 4-entry ring while the host does not read it
  host.consume[1] = 0;
  for (int k = 0; k < 3; k++) begin
    msl_tb_job job = control_job(1, 0);
    jobs.push_back(job);
    host.submit(1, job);
  end
  host.wait_jobs(jobs, 20_000, "first pass");
  for (int k = 0; k < 3; k++) begin
    msl_tb_job job = control_job(1, 0);
    jobs.push_back(job);
    host.put_desc(1, job);
  end
  host.ring(1);
  cycles(2000);
  foreach (jobs[i]) begin
    if (i >= 3 && jobs[i].fetched)
      msl_tb_report::error($sformatf(
                           "%s fetched while the completion ring was full", jobs[i].describe()));
  end
  host.consume[1] = 1;
  host.wait_jobs(jobs, 20_000, "after draining a full ring");

  // several passes over every ring
  for (int pass = 0; pass < 40; pass++) begin
    foreach (queues[i]) begin
      if (!host.ring_full(queues[i]) && rng.chance(70)) begin
        msl_tb_job job = control_job(queues[i], funcs[i]);
        jobs.push_back(job);
        host.put_desc(queues[i], job);
        if (rng.chance(60)) host.ring(queues[i]);
      end
    end
    if (rng.chance(20)) host.consume[queues[rng.range(0, 3)]] = rng.chance(50);
    cycles(int'(rng.range(0, 60)));
  end
  foreach (queues[i]) begin
    host.consume[queues[i]] = 1;
    host.ring(queues[i]);
  end
  host.wait_jobs(jobs, 100_000, "ring passes");

  // an accepted CONFIG write starts both rings again from slot 0
  for (int round = 0; round < 3; round++) begin
    host.setup_queue(30, 7, 3, 1, 1, 4);
    for (int k = 0; k < 1 + round; k++) begin
      msl_tb_job job = control_job(30, 7);
      jobs.push_back(job);
      host.submit(30, job);
    end
    host.wait_jobs(jobs, 20_000, "ring restart");
    cycles(200);
  end
  foreach (queues[i]) begin
    if (sb.qs[queues[i]].completions < (1 << sizes[i]) + 1)
      msl_tb_report::error(
          $sformatf(
          "queue %0d made %0d completions, too few to wrap", queues[i], sb.qs[queues[i]].completions
          ));
  end
  drain();
endtask

// DESCRIPTOR READ ERRORS
task t_desc_error();
  msl_tb_job jobs[$];
  start();
  host.setup_queue(3, 0, 3);
  host.setup_queue(8, 9, 2);
  for (int k = 0; k < 12; k++) begin
    int q = (k % 2 == 0) ? 3 : 8;
    msl_tb_qstate st = sb.qs[q];
    msl_tb_job job = control_job(q, st.func);
    if (k % 3 != 1) begin
      bit [63:0] slot_addr = st.sq_base + 64'(64 * host.sq_tail[q]);
      mem.add_error(slot_addr, slot_addr + 64, (k % 2 == 0) ? 2'b10 : 2'b11, 1, 0, 1);
      job.allowed.delete();
      job.allowed.push_back(8'h08);
    end
    jobs.push_back(job);
    host.submit(q, job);
  end
  host.wait_jobs(jobs, 50_000, "descriptor errors");
  drain();
endtask

// COMPLETION-WRITE ERROR, YOUNGER JOBS AND DROPPED
task t_cpl_error();
  msl_tb_job jobs[$];
  bit [31:0] value;
  int dropped = 0;
  int q = 6;
  msl_tb_qstate st;
  mem.wr_lat_min = 20;
  mem.wr_lat_max = 60;
  start();
  host.setup_queue(q, 4, 3, 1, 1, 8);
  st = sb.qs[q];
  mem.add_error(st.cq_base + 64'(16 * 2), st.cq_base + 64'(16 * 3), 2'b10, 0, 1, 1);
  for (int k = 0; k < 7; k++) begin
    msl_tb_job job = control_job(q, 4);
    job.cpl_rule = (k < 2) ? msl_tb_job::CPL_REQUIRED : msl_tb_job::CPL_OPTIONAL;
    jobs.push_back(job);
    host.put_desc(q, job);
  end
  host.ring(q);
  cycles(3000);
  host.wait_idle(q, 20_000, "completion error");
  read_status(q, value);
  if (!value[ST_ERROR] || !value[ST_CPL_ERROR])
    msl_tb_report::error(
        $sformatf("STATUS %h lacks ERROR and CPL_ERROR after a completion-write error", value));
  foreach (jobs[i]) begin
    if (i > 2 && jobs[i].fetched && !jobs[i].done) dropped++;
  end
  msl_tb_report::info($sformatf(
                      "completion error: %0d younger jobs dropped, %0d written after the error",
                      dropped,
                      st.written_after_error
                      ));
  if (int'(value[31:24]) != dropped)
    msl_tb_report::error(
        $sformatf(
        "DROPPED reads %0d, %0d younger fetched jobs have no completion", value[31:24], dropped));
  if (sb.qs[q].irqs == 0) msl_tb_report::error("no interrupt after a completion-write error");
  foreach (jobs[i]) if (!jobs[i].done) jobs[i].dropped = 1;

  // an accepted CONFIG write restarts the queue
  host.disable_queue(q);
  host.wait_idle(q, 2000, "after disable");
  host.setup_queue(q, 4, 3, 1, 1, 8);
  read_status(q, value);
  if (value[31:16] != 16'h0001)
    msl_tb_report::error($sformatf("STATUS %h after an accepted CONFIG write", value));
  jobs.delete();
  for (int k = 0; k < 10; k++) begin
    msl_tb_job job = control_job(q, 4);
    jobs.push_back(job);
    host.submit(q, job);
  end
  host.wait_jobs(jobs, 50_000, "after restart");
  drain();
endtask

// QUEUE DISABLE AND REBIND WITH JOBS IN FLIGHT
task t_disable_rebind();
  msl_tb_job jobs[$];
  bit [31:0] value;
  int q = 11;
  longint disable_cycle;
  start();
  host.setup_queue(q, 2, 3, 1, 1, 4);
  mem.add_slow(sq_base_of(2, q), sq_base_of(2, q) + 64'h1000, 600);
  for (int k = 0; k < 6; k++) begin
    msl_tb_job job = control_job(q, 2);
    jobs.push_back(job);
    host.put_desc(q, job);
  end
  host.ring(q);
  while (sb.fetch_order.size() == 0) cycles(1);
  cycles(20);
  host.disable_queue(q);
  disable_cycle = cycle;
  read_status(q, value);
  if (value[ST_IDLE]) msl_tb_report::error("queue IDLE with a descriptor fetch outstanding");
  host.write(qreg_addr(2, q, REG_SQ_BASE_LO), 32'h0000_4000);
  host.expect_reg(qreg_addr(2, q, REG_SQ_BASE_LO), sq_base_of(2, q) & 64'hFFFF_FFFF, '1,
                  "SQ_BASE_LO written while not IDLE");
  read_status(q, value);
  if (!value[ST_CFG_IGNORED])
    msl_tb_report::error("no CFG_IGNORED for a base write while not IDLE");
  host.write(qreg_addr(2, q, REG_STATUS), 32'h0004_0000);
  host.write(reg_addr(0, REG_QUEUE_BIND + 4 * q), 32'h0004_0108);
  host.expect_reg(reg_addr(0, REG_QUEUE_BIND + 4 * q), 32'h0004_0102, '1,
                  "QUEUE_BIND written while not IDLE");
  read_status(q, value);
  if (!value[ST_CFG_IGNORED]) msl_tb_report::error("no CFG_IGNORED for a rebind while not IDLE");
  host.wait_idle(q, 20_000, "disable");
  // Jobs decided before the disable are still read, and the queue cap of 4 bounds them
  foreach (jobs[i]) begin
    if (jobs[i].fetched && jobs[i].fetch_cycle > disable_cycle + 8 && i >= 4)
      msl_tb_report::error($sformatf("%s fetched after its queue was disabled", jobs[i].describe()
                           ));
  end
  forget_unfetched(q);
  host.wait_jobs(jobs, 20_000, "disable");
  msl_tb_report::info(
      $sformatf("disable: %0d of 6 jobs fetched before the queue stopped", sb.fetch_order.size()));

  // rebind to another function and run there
  mem.slow_rules.delete();
  host.setup_queue(q, 8, 2, 1, 1, 4);
  host.expect_reg(qreg_addr(2, q, REG_CONFIG), 0, '1, "queue block in the old page after rebind");
  host.expect_reg(qreg_addr(8, q, REG_CONFIG), 32'h0000_0302, '1,
                  "queue block in the new page after rebind");
  jobs.delete();
  for (int k = 0; k < 9; k++) begin
    msl_tb_job job = control_job(q, 8);
    jobs.push_back(job);
    host.submit(q, job);
  end
  host.wait_jobs(jobs, 50_000, "rebind");
  drain();
endtask

// FUNCTION LEVEL RESET
task t_flr();
  msl_tb_job jobs[$];
  msl_tb_job other[$];
  bit [31:0] value;
  int taken;
  start();
  host.setup_queue(1, 1, 3);
  host.setup_queue(2, 2, 3);
  host.setup_queue(3, 0, 3);
  host.setup_queue(4, 1, 2);
  mem.add_slow(func_base(1), func_base(1) + FUNC_WINDOW, 500);

  // VF 1 with a staging read and descriptor fetches outstanding
  begin
    msl_tb_job job = sign_job(4, random_key(), rng.wide256());
    longint start_wait = cycle;
    job.cpl_rule = msl_tb_job::CPL_FORBIDDEN;
    jobs.push_back(job);
    host.submit(4, job);
    while (job.first_stage_cycle < 0 && cycle - start_wait < 5000) cycles(4);
    if (job.first_stage_cycle < 0) msl_tb_report::error("sign job of VF 1 never read its operands");
  end
  for (int k = 0; k < 3; k++) begin
    msl_tb_job job = control_job(1, 1);
    job.cpl_rule = msl_tb_job::CPL_FORBIDDEN;
    jobs.push_back(job);
    host.submit(1, job);
  end
  for (int k = 0; k < 6; k++) begin
    int q = (k % 2 == 0) ? 2 : 3;
    msl_tb_job job = control_job(q, sb.qs[q].func);
    other.push_back(job);
    host.submit(q, job);
  end
  cycles(20);
  sb.qs[1].flr_frozen = 1;
  sb.qs[4].flr_frozen = 1;
  ep.request_flr(1);
  cycles(1);
  host.read(reg_addr(1, REG_BLOCK_ID), value);
  if (ep.flr_pending[1] && value != 0)
    msl_tb_report::error($sformatf("page of a function in reset reads %h", value));
  while (ep.flr_pending[1] && cycle - ep.flr_req_cycle[1] < 5000) cycles(1);
  if (ep.flr_pending[1]) msl_tb_report::error("no flr_done[1]");

  // first cycle after the function reset
  host.read(reg_addr(1, REG_BLOCK_ID), value);
  if (value != BLOCK_ID_VALUE)
    msl_tb_report::error($sformatf(
                         "BLOCK_ID of function 1 reads %h in the cycle after flr_done", value));
  for (int k = 0; k < 6; k++) begin
    int q = (k % 2 == 0) ? 2 : 3;
    msl_tb_job job = control_job(q, sb.qs[q].func);
    other.push_back(job);
    host.submit(q, job);
  end
  host.wait_jobs(other, 50_000, "other functions during an FLR");
  cycles(1500);
  if (requests_after(1, ep.flr_done_cycle[1]) != 0)
    msl_tb_report::error("AXI requests of function 1 after its flr_done");
  foreach (jobs[i]) jobs[i].dropped = 1;
  host.expect_reg(reg_addr(0, REG_QUEUE_BIND + 4 * 1), 32'h0004_0101, '1, "binding after FLR");
  for (int off = 0; off < 32; off += 4)
    host.expect_reg(qreg_addr(1, 1, off), (off == REG_STATUS) ? 32'h0001_0000 : 0, '1, $sformatf(
                    "queue block offset %0h after FLR", off));

  // the function works again after it is set up
  mem.slow_rules.delete();
  host.setup_queue(1, 1, 3);
  jobs.delete();
  for (int k = 0; k < 5; k++) begin
    msl_tb_job job = control_job(1, 1);
    jobs.push_back(job);
    host.submit(1, job);
  end
  host.wait_jobs(jobs, 50_000, "after FLR");

  // a falling func_enable drops work but keeps registers
  mem.add_slow(func_base(2), func_base(2) + FUNC_WINDOW, 400);
  jobs.delete();
  for (int k = 0; k < 3; k++) begin
    msl_tb_job job = control_job(2, 2);
    job.cpl_rule = msl_tb_job::CPL_OPTIONAL;
    jobs.push_back(job);
    host.submit(2, job);
  end
  cycles(100);
  sb.qs[2].flr_frozen = 1;
  ep.func_enable[2]   = 0;
  cycles(1500);
  host.expect_reg(qreg_addr(2, 2, REG_SQ_BASE_LO), sq_base_of(2, 2) & 64'hFFFF_FFFF, '1,
                  "SQ_BASE_LO kept with the function disabled");
  host.expect_reg(qreg_addr(2, 2, REG_CONFIG), 32'h0000_0303, '1,
                  "CONFIG kept with the function disabled");
  if (ep.flr_done_cycle[2] >= 0) msl_tb_report::error("flr_done[2] for a falling func_enable");
  foreach (jobs[i]) if (!jobs[i].done) jobs[i].dropped = 1;
  ep.func_enable[2] = 1;
  mem.slow_rules.delete();

  // PF reset takes every function, PF register and slot
  host.write(reg_addr(0, REG_FUNC_CAP + 4 * 6), 32'd3);
  for (int q = 1; q <= 4; q++) sb.qs[q].flr_frozen = 1;
  ep.request_flr(0);
  while (ep.flr_pending[0] && cycle - ep.flr_req_cycle[0] < 5000) cycles(10);
  if (ep.flr_pending[0]) msl_tb_report::error("no flr_done[0]");
  cycles(20);
  for (int f = 1; f < 64; f++)
    if (ep.flr_done_cycle[f] > ep.flr_req_cycle[0])
      msl_tb_report::error($sformatf("flr_done[%0d] pulsed for a PF reset", f));
  host.expect_reg(reg_addr(0, REG_FUNC_CAP + 4 * 6), 32'd16, '1, "FUNC_CAP after PF FLR");
  host.expect_reg(reg_addr(0, REG_QUEUE_BIND + 4 * 2), 32'h0004_0100, '1,
                  "QUEUE_BIND after PF FLR");
  host.expect_reg(qreg_addr(0, 3, REG_CONFIG), 0, '1, "PF queue CONFIG after PF FLR");
  for (int q = 0; q < 64; q++) begin
    foreach (sb.qs[q].jobs[i]) if (!sb.qs[q].jobs[i].done) sb.qs[q].jobs[i].dropped = 1;
    sb.qs[q].active = 0;
  end
  drain(100);
endtask

// RESET IN MID-TRAFFIC
task t_reset();
  for (int round = 0; round < 3; round++) begin
    msl_tb_axil_req reqs[$];
    msl_tb_axil_req req;
    msl_tb_job jobs[$];
    int taken;
    start();
    host.setup_queue(0, 0, 3);
    host.setup_queue(13, 6, 4);
    for (int k = 0; k < 10; k++) begin
      int q = (k % 2 == 1) ? 13 : 0;
      msl_tb_job job = (k % 4 == 3) ? sign_job(
          q, random_key(), rng.wide256()
      ) : control_job(
          q, sb.qs[q].func
      );
      job.cpl_rule = msl_tb_job::CPL_OPTIONAL;
      jobs.push_back(job);
      host.submit(q, job);
    end
    cycles(int'(rng.range(5, 400)));
    req = new();
    req.addr = reg_addr(6, REG_BLOCK_ID);
    reqs.push_back(req);
    req = new();
    req.addr = qreg_addr(6, 13, REG_CONFIG);
    reqs.push_back(req);
    reset_dut(int'(rng.range(1, 12)), reqs);
    while (!reqs[1].done) cycles(1);
    if (reqs[0].accept_cycle != release_cycle + 2)
      msl_tb_report::error($sformatf(
                           "access after a reset in traffic accepted %0d cycles late",
                           reqs[0].accept_cycle - release_cycle - 2
                           ));
    if (reqs[0].rdata != BLOCK_ID_VALUE)
      msl_tb_report::error($sformatf("BLOCK_ID after reset reads %h", reqs[0].rdata));
    if (reqs[1].rdata != 0)
      msl_tb_report::error($sformatf("queue block of VF 6 after reset reads %h", reqs[1].rdata));
    wait_ready(taken);
    if (taken > 1024 + 16)
      msl_tb_report::error($sformatf("READY rose %0d cycles after reset", taken));
    host.expect_reg(reg_addr(0, REG_QUEUE_BIND + 4 * 13), 32'h0004_0100, '1,
                    "QUEUE_BIND after reset");
    if (mem.outstanding_rd != 0 || mem.outstanding_wr != 0)
      msl_tb_report::error("memory model kept bursts over reset");
    host.setup_queue(13, 6, 4);
    jobs.delete();
    for (int k = 0; k < 6; k++) begin
      msl_tb_job job = control_job(13, 6);
      jobs.push_back(job);
      host.submit(13, job);
    end
    host.wait_jobs(jobs, 50_000, "after reset");
  end
  drain();
endtask

// BACKPRESSURE ON EVERY CHANNEL
task t_backpressure();
  msl_tb_job jobs[$];
  int queues[6] = '{0, 1, 2, 40, 41, 62};
  int funcs[6] = '{0, 0, 3, 3, 17, 63};
  mem.set_backpressure(35, 60);
  mem.reorder = 1;
  mem.rd_lat_min = 1;
  mem.rd_lat_max = 80;
  mem.wr_lat_min = 1;
  mem.wr_lat_max = 80;
  axil.b_ready_pct = 30;
  axil.r_ready_pct = 30;
  axil.valid_delay_max = 6;
  ep.irq_ready_pct = 10;
  ent.gap_pct = 70;
  host.consume_delay_max = 50;
  start();
  foreach (queues[i])
    host.setup_queue(queues[i], funcs[i], int'(rng.range(2, 5)), rng.chance(80), int'(rng.range(0, 4
                     )), int'(rng.range(1, 4)));
  for (int k = 0; k < 150; k++) begin
    int i = int'(rng.range(0, 5));
    if (!host.ring_full(queues[i])) begin
      msl_tb_job job = control_job(queues[i], funcs[i]);
      jobs.push_back(job);
      host.put_desc(queues[i], job);
      if (rng.chance(50)) host.ring(queues[i]);
    end
    cycles(int'(rng.range(0, 20)));
  end
  foreach (queues[i]) host.ring(queues[i]);
  host.wait_jobs(jobs, 300_000, "backpressure");
  drain(500);
endtask
