// HOST DRIVER
class msl_tb_host;
  virtual msl_tb_if vif;
  msl_tb_rng rng;
  msl_tb_axil axil;
  msl_tb_axi_mem mem;
  msl_tb_scoreboard sb;
  msl_tb_model model;

  int sq_tail[64];
  int cq_head[64];
  bit cq_phase[64];
  bit consume[64];
  int consume_delay_max = 0;
  bit [63:0] buffer_next[64];
  int job_count;
  bit stop_consumer;

  function new(virtual msl_tb_if vif, msl_tb_rng rng, msl_tb_axil axil, msl_tb_axi_mem mem,
               msl_tb_scoreboard sb, msl_tb_model model);
    this.vif = vif;
    this.rng = rng;
    this.axil = axil;
    this.mem = mem;
    this.sb = sb;
    this.model = model;
    reset();
  endfunction

  function void reset();
    for (int q = 0; q < 64; q++) begin
      sq_tail[q]  = 0;
      cq_head[q]  = 0;
      cq_phase[q] = 1;
      consume[q]  = 0;
    end
    for (int f = 0; f < 64; f++) buffer_next[f] = func_base(f) + 64'h4000_0000;
  endfunction

  task cycles(int count);
    repeat (count) begin
      @(negedge vif.clk);
      #2;
    end
  endtask

  // REGISTER ACCESS
  task write(bit [17:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    msl_tb_axil_req req = new();
    req.is_write = 1;
    req.addr = addr;
    req.data = data;
    req.strb = strb;
    axil.push(req);
    while (!req.done) cycles(1);
  endtask

  task read(bit [17:0] addr, output bit [31:0] data);
    msl_tb_axil_req req = new();
    req.is_write = 0;
    req.addr = addr;
    axil.push(req);
    while (!req.done) cycles(1);
    data = req.rdata;
  endtask

  task expect_reg(bit [17:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] value;
    read(addr, value);
    if ((value & mask) != (expected & mask))
      msl_tb_report::error(
          $sformatf("%s at %h reads %h, expected %h (mask %h)", what, addr, value, expected, mask));
  endtask

  // BUFFERS
  // A buffer can be placed so that it crosses a 4 KiB page at a given byte.
  function bit [63:0] alloc(int f, int bytes, int cross_at = -1);
    bit [63:0] addr = buffer_next[f];
    if (cross_at >= 0) begin
      bit [63:0] page_end = ((addr >> 12) + 1) << 12;
      addr = page_end - 64'(cross_at);
    end else begin
      addr = addr + 64'(rng.range(0, 15));
    end
    buffer_next[f] = ((addr + 64'(bytes) + 64'd63) >> 6) << 6;
    return addr;
  endfunction

  // QUEUE SETUP
  task bind_queue(int q, int f, int weight = 1, int cap = 4);
    write(reg_addr(0, REG_QUEUE_BIND + 4 * q), 32'(f) | (32'(weight) << 8) | (32'(cap) << 16));
  endtask

  task setup_queue(int q, int f, int log2_size, bit irq_enable = 1, int weight = 1, int cap = 4);
    msl_tb_qstate st = sb.qs[q];
    bit [63:0] sq = sq_base_of(f, q);
    bit [63:0] cq = cq_base_of(f, q);
    int size = 1 << log2_size;
    if (st.active) begin
      disable_queue(q);
      wait_idle(q, 400_000, "setup");
    end
    bind_queue(q, f, weight, cap);
    write(qreg_addr(f, q, REG_SQ_BASE_LO), sq[31:0]);
    write(qreg_addr(f, q, REG_SQ_BASE_HI), sq[63:32]);
    write(qreg_addr(f, q, REG_CQ_BASE_LO), cq[31:0]);
    write(qreg_addr(f, q, REG_CQ_BASE_HI), cq[63:32]);
    mem.fill(cq, 16 * size, 8'h00);
    foreach (st.jobs[i]) if (!st.jobs[i].done) st.jobs[i].dropped = 1;
    st.jobs.delete();
    st.active = 1;
    st.func = f;
    st.sq_base = sq;
    st.cq_base = cq;
    st.size = size;
    st.irq_enable = irq_enable;
    st.ring_reset();
    sq_tail[q]  = 0;
    cq_head[q]  = 0;
    cq_phase[q] = 1;
    consume[q]  = 1;
    write(qreg_addr(f, q, REG_CONFIG),
          32'(log2_size) | (32'h1 << CFG_ENABLE) | (32'(irq_enable) << CFG_IRQ_ENABLE));
  endtask

  task disable_queue(int q);
    msl_tb_qstate st = sb.qs[q];
    bit [31:0] value = 32'($clog2(st.size)) | (32'(st.irq_enable) << CFG_IRQ_ENABLE);
    write(qreg_addr(st.func, q, REG_CONFIG), value);
  endtask

  // SUBMISSION
  function bit ring_full(int q);
    msl_tb_qstate st = sb.qs[q];
    int open = 0;
    foreach (st.jobs[i]) if (!st.jobs[i].done && !st.jobs[i].dropped) open++;
    return open >= st.size - 1;
  endfunction

  function void put_desc(int q, msl_tb_job job);
    msl_tb_qstate st = sb.qs[q];
    bit [511:0] bits = job.desc;
    bit [63:0] addr = st.sq_base + 64'(64 * sq_tail[q]);
    for (int i = 0; i < 64; i++) mem.poke(addr + 64'(i), bits[8*i+:8]);
    job.id = job_count++;
    job.queue = q;
    job.func = st.func;
    job.index = sq_tail[q];
    st.jobs.push_back(job);
    sb.all_jobs.push_back(job);
    sq_tail[q] = (sq_tail[q] + 1) % st.size;
  endfunction

  task ring(int q);
    msl_tb_qstate st = sb.qs[q];
    write(qreg_addr(st.func, q, REG_SQ_TAIL), 32'(sq_tail[q]));
    st.tail_acked = sq_tail[q];
    foreach (st.jobs[i])
      if (st.jobs[i].doorbell_cycle < 0) st.jobs[i].doorbell_cycle = msl_tb_report::cycle;
  endtask

  task submit(int q, msl_tb_job job);
    while (ring_full(q)) cycles(8);
    put_desc(q, job);
    ring(q);
  endtask

  // A job that passes decode or fails it, with the model's expectation
  function msl_tb_job plain_job(int q, msl_pkg::desc_t desc);
    msl_tb_job job = new();
    job.desc = desc;
    job.allowed.push_back(model.decode(desc, sb.qs[q].func));
    return job;
  endfunction

  // COMPLETION CONSUMER
  task consumer();
    while (!stop_consumer) begin
      for (int q = 0; q < 64; q++) begin
        msl_tb_qstate st = sb.qs[q];
        if (st.active && consume[q]) begin
          // Only the byte holding the phase bit is read. A whole entry read on
          // every queue every other cycle was a hot spot with many queues.
          bit [7:0] phase_byte = mem.peek(st.cq_base + 64'(16 * cq_head[q] + 15));
          if (phase_byte[0] == cq_phase[q]) begin
            cq_head[q] = (cq_head[q] + 1) % st.size;
            if (cq_head[q] == 0) cq_phase[q] = !cq_phase[q];
            if (consume_delay_max > 0) cycles(int'(rng.range(0, consume_delay_max)));
            write(qreg_addr(st.func, q, REG_CQ_HEAD), 32'(cq_head[q]));
            st.head_acked = cq_head[q];
          end
        end
      end
      cycles(2);
    end
  endtask

  // wait until every listed job is done, dropped or timed out
  task wait_jobs(msl_tb_job jobs[$], int timeout, string what);
    longint start = msl_tb_report::cycle;
    bit open = 1;
    while (open) begin
      open = 0;
      foreach (jobs[i])
      if (!jobs[i].done && !jobs[i].dropped && jobs[i].cpl_rule != msl_tb_job::CPL_FORBIDDEN)
        open = 1;
      if (open && msl_tb_report::cycle - start > timeout) begin
        foreach (jobs[i]) begin
          if (!jobs[i].done && !jobs[i].dropped && jobs[i].cpl_rule != msl_tb_job::CPL_FORBIDDEN) begin
            msl_tb_report::error($sformatf(
                                 "%s: no completion for %s within %0d cycles (fetched %0d)",
                                 what,
                                 jobs[i].describe(),
                                 timeout,
                                 jobs[i].fetched
                                 ));
            jobs[i].dropped = 1;
          end
        end
        return;
      end
      if (open) cycles(4);
    end
  endtask

  task wait_idle(int q, int timeout, string what);
    bit [31:0] value;
    longint start = msl_tb_report::cycle;
    do begin
      read(qreg_addr(sb.qs[q].func, q, REG_STATUS), value);
      if (value[ST_IDLE]) return;
      cycles(8);
    end while (msl_tb_report::cycle - start < timeout);
    msl_tb_report::error($sformatf("%s: queue %0d not IDLE within %0d cycles", what, q, timeout));
  endtask
endclass
