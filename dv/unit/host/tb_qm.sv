module tb_qm;
  import msl_pkg::*;

  localparam int unsigned DESC_WORDS = 8;
  localparam int unsigned TIMEOUT_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic scrub_done = 1'b0;
  always #1 clk = !clk;

  msl_qcfg_if qcfg ();
  msl_fnrst_if fnrst ();
  msl_dma_rd_if desc_rd ();
  msl_dma_wr_if cpl_wr ();
  msl_job_if job ();

  logic   irq_valid;
  logic   irq_ready = 1'b0;
  queue_t irq_queue;
  func_t  irq_func;

  logic tamper = 1'b0;

  msl_qm dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .scrub_done(scrub_done),
      .tamper    (tamper),
      .qcfg      (qcfg),
      .fnrst     (fnrst),
      .desc_rd   (desc_rd),
      .cpl_wr    (cpl_wr),
      .job       (job),
      .irq_valid (irq_valid),
      .irq_ready (irq_ready),
      .irq_queue (irq_queue),
      .irq_func  (irq_func)
  );

  int cycle = 0;
  always @(posedge clk) cycle++;

  // Every posedge block reads the same stamp, and a signal set at a negedge
  // is first sampled in the cycle of the stamp it reads there
  int stamp = 0;
  always @(posedge clk) stamp <= stamp + 1;

  // CHECKS
  int    errors = 0;
  string first_error = "";

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      if (errors == 0) first_error = message;
      errors++;
      if (errors <= 20) $display("%0d ERROR %s", cycle, message);
    end
  endtask

  task automatic verdict(input string name);
    if (errors == 0) $display("TEST %s PASS", name);
    else $display("TEST %s FAIL %s (%0d errors)", name, first_error, errors);
    errors = 0;
    first_error = "";
  endtask

  // HOST MEMORY AND QUEUE MIRROR
  logic  [63:0] memory    [    addr_t];
  addr_t        sq_base_of[NUM_QUEUES];
  addr_t        cq_base_of[NUM_QUEUES];
  int           size_of   [NUM_QUEUES];
  int           func_of   [NUM_QUEUES];
  bit           irq_on    [NUM_QUEUES];

  typedef struct {
    int      tag;
    int      slot;
    bit      desc_error;
    status_e status;
    bit      tamper_rule;  // status decided at the write by the tamper rule
  } expect_t;

  expect_t pending_cpl  [NUM_QUEUES] [$];  // submitted, completion not yet written
  int      pending_disp [NUM_QUEUES] [$];  // tags to be dispatched, in order
  int      host_tail    [NUM_QUEUES];
  int      model_tail   [NUM_QUEUES];
  bit      model_phase  [NUM_QUEUES];
  int      written      [NUM_QUEUES];
  bit      cpl_failed   [NUM_QUEUES];
  bit      auto_consume [NUM_QUEUES];
  bit      fetch_banned [NUM_QUEUES];
  int      fetch_count  [NUM_QUEUES];
  bit      ended        [int];
  int      next_tag = 1;
  int      fetch_order  [         $];

  // The dispatcher never ends a job DESC_ERROR, so that code is left out
  function automatic status_e status_of(input int tag);
    status_e status;
    status = status_e'(8'((tag * 7) % 16));
    return (status == STS_DESC_ERROR) ? STS_SUCCESS : status;
  endfunction

  function automatic int queue_of_sq(input addr_t addr);
    /*verilator unroll_disable*/
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (size_of[q] != 0 && addr >= sq_base_of[q] && addr < sq_base_of[q] + 64 * size_of[q])
        return q;
    end
    return -1;
  endfunction

  function automatic int queue_of_cq(input addr_t addr);
    /*verilator unroll_disable*/
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (size_of[q] != 0 && addr >= cq_base_of[q] && addr < cq_base_of[q] + 16 * size_of[q])
        return q;
    end
    return -1;
  endfunction

  // MODEL SETTINGS
  bit read_error[addr_t];
  int read_ready_pct = 70;
  int read_latency = 20;
  int read_jitter = 8;
  int data_gap_pct = 20;
  bit void_on_reset = 1'b0;
  int max_reads_seen = 0;
  bit excuse_next_write = 1'b0;  // completion offered to the DMA when the reset came
  bit excuse_next_read = 1'b0;  // descriptor read offered to the DMA when the reset came
  logic [NUM_FUNCS-1:0] reset_waiting = '0;  // FLR requested, set not yet in service
  bit tamper_rule_on = 1'b0;  // new jobs are checked against the tamper rule
  int tamper_rise_stamp = -1;
  int alloc_stamp = -1;  // fetch decision of the last job

  assign qcfg.flr_waiting = reset_waiting;

  // CONFIGURATION, AS THE REGISTER BLOCK WOULD DRIVE IT
  task automatic clear_config();
    /*verilator unroll_disable*/
    for (int q = 0; q < NUM_QUEUES; q++) begin
      qcfg.sq_base[q]   = '0;
      qcfg.cq_base[q]   = '0;
      qcfg.log2_size[q] = '0;
      qcfg.bind_func[q] = '0;
      qcfg.weight[q]    = 8'd1;
      qcfg.queue_cap[q] = 5'd4;
      qcfg.sq_tail[q]   = '0;
      qcfg.cq_head[q]   = '0;
      size_of[q]        = 0;
      func_of[q]        = 0;
      irq_on[q]         = 1'b0;
      pending_cpl[q].delete();
      pending_disp[q].delete();
      host_tail[q]    = 0;
      model_tail[q]   = 0;
      model_phase[q]  = 1'b1;
      written[q]      = 0;
      cpl_failed[q]   = 1'b0;
      auto_consume[q] = 1'b1;
      fetch_banned[q] = 1'b0;
      fetch_count[q]  = 0;
    end
    /*verilator unroll_disable*/
    for (int f = 0; f < NUM_FUNCS; f++) qcfg.func_cap[f] = 5'd16;
    qcfg.enable      = '0;
    qcfg.irq_enable  = '0;
    qcfg.ring_reset  = '0;
    qcfg.tail_error  = '0;
    qcfg.func_enable = '1;
    memory.delete();
    ended.delete();
    fetch_order.delete();
  endtask

  task automatic setup_queue(input int q, input int func, input int log2, input int weight = 1,
                             input int cap = 4, input bit irq = 1'b1,
                             input addr_t sq_base = 64'h1_0000_0000 + 64'h10_0000 * q,
                             input addr_t cq_base = 64'h2_0000_0030 + 64'h10_0000 * q);
    qcfg.sq_base[q]    = sq_base;
    qcfg.cq_base[q]    = cq_base;
    qcfg.log2_size[q]  = 4'(log2);
    qcfg.bind_func[q]  = func_t'(func);
    qcfg.weight[q]     = 8'(weight);
    qcfg.queue_cap[q]  = 5'(cap);
    qcfg.irq_enable[q] = irq;
    sq_base_of[q]      = sq_base;
    cq_base_of[q]      = cq_base;
    size_of[q]         = 1 << log2;
    func_of[q]         = func;
    irq_on[q]          = irq;
    ring_reset_queue(q);
    qcfg.enable[q] = 1'b1;
  endtask

  // Accepted CONFIG write: doorbells and ring state back to zero
  task automatic ring_reset_queue_steps(input int q);
    @(negedge clk);
    qcfg.sq_tail[q]    = '0;
    qcfg.cq_head[q]    = '0;
    qcfg.ring_reset[q] = 1'b1;
    @(negedge clk);
    qcfg.ring_reset[q] = 1'b0;
    pending_cpl[q].delete();
    pending_disp[q].delete();
    host_tail[q] = 0;
    model_tail[q] = 0;
    model_phase[q] = 1'b1;
    cpl_failed[q] = 1'b0;
    fetch_banned[q] = 1'b0;
  endtask

  // Steps that wait run in a process of their own, and the task of the same name only
  // hands them over, so Verilator compiles them once instead of inlining them at every call.
  int ring_reset_queue_q;
  int ring_resets_asked = 0;
  int ring_resets_done = 0;

  initial begin
    forever begin
      wait (ring_resets_asked != ring_resets_done);
      ring_reset_queue_steps(ring_reset_queue_q);
      ring_resets_done++;
    end
  end

  task automatic ring_reset_queue(input int q);
    ring_reset_queue_q = q;
    ring_resets_asked++;
    wait (ring_resets_done == ring_resets_asked);
  endtask

  // Fill descriptors and ring the SQ doorbell, waiting for room in the ring
  task automatic submit_steps(input int q, input int count, input int error_slot);
    /*verilator unroll_disable*/
    for (int n = 0; n < count; n++) begin
      int    slot;
      int    tag;
      addr_t addr;
      slot = host_tail[q];
      while (((slot + 1) % size_of[q]) == int'(qcfg.sq_head[q])) @(negedge clk);
      tag = next_tag++;
      addr = sq_base_of[q] + 64 * slot;
      memory[addr] = {32'(tag), 8'(slot % 32), 8'h00, 8'h00, 8'h01};
      /*verilator unroll_disable*/
      for (int w = 1; w < DESC_WORDS; w++) memory[addr+8*w] = {32'(tag), 8'(w), 24'(q)};
      if (slot == error_slot) read_error[addr] = 1'b1;
      else read_error.delete(addr);
      pending_cpl[q].push_back('{tag: tag, slot: slot, desc_error: slot == error_slot,
                               status: (slot == error_slot) ? STS_DESC_ERROR : status_of(tag),
                               tamper_rule: tamper_rule_on});
      if (slot != error_slot) pending_disp[q].push_back(tag);
      host_tail[q] = (slot + 1) % size_of[q];
    end
    @(negedge clk);
    qcfg.sq_tail[q] = ring_idx_t'(host_tail[q]);
  endtask

  int submit_q;
  int submit_count;
  int submit_error_slot;
  int submits_asked = 0;
  int submits_done = 0;

  initial begin
    forever begin
      wait (submits_asked != submits_done);
      submit_steps(submit_q, submit_count, submit_error_slot);
      submits_done++;
    end
  end

  task automatic submit(input int q, input int count, input int error_slot = -1);
    submit_q = q;
    submit_count = count;
    submit_error_slot = error_slot;
    submits_asked++;
    wait (submits_done == submits_asked);
  endtask

  // HOST COMPLETION READER
  int consume_pct = 30;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (auto_consume[q] && size_of[q] != 0 && int'(qcfg.cq_head[q]) != model_tail[q] &&
            ($urandom % 100) < consume_pct) begin
          qcfg.cq_head[q] = ring_idx_t'((int'(qcfg.cq_head[q]) + 1) % size_of[q]);
        end
      end
    end
  end

  // DESCRIPTOR READ MODEL
  typedef struct {
    addr_t addr;
    func_t func;
    int    due;
    int    sent;
    bit    voided;
  } read_t;

  read_t reads[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      desc_rd.req_ready  = 1'b0;
      desc_rd.data_valid = 1'b0;
      desc_rd.id_busy    = '0;
      reads.delete();
    end else begin
      desc_rd.req_ready = ($urandom % 100) < read_ready_pct;
      while (reads.size() != 0 && reads[0].voided && !desc_rd.data_valid) void'(reads.pop_front());
      if (!desc_rd.data_valid && reads.size() != 0 && reads[0].due <= cycle &&
          ($urandom % 100) >= data_gap_pct) begin
        addr_t addr;
        addr               = reads[0].addr + 8 * reads[0].sent;
        desc_rd.data_valid = 1'b1;
        desc_rd.data       = memory.exists(addr) ? memory[addr] : 64'hDEAD_0000_0000_0000;
        desc_rd.data_id    = AXI_ID_QM;
        desc_rd.data_last  = (reads[0].sent == DESC_WORDS - 1);
        desc_rd.data_err   = read_error.exists(reads[0].addr) && reads[0].sent == 3;
      end
      desc_rd.id_busy = '0;
      desc_rd.id_busy[AXI_ID_QM] = (reads.size() != 0);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (desc_rd.req_valid && desc_rd.req_ready) begin
        int q;
        q = queue_of_sq(desc_rd.req_addr);
        check(q >= 0, $sformatf("descriptor read outside every SQ: %h", desc_rd.req_addr));
        check(desc_rd.req_bytes == 64 && desc_rd.req_raw && desc_rd.req_id == AXI_ID_QM,
              "descriptor read attributes");
        if (q >= 0) begin
          bit excused;
          excused = excuse_next_read;
          check(desc_rd.req_func == func_t'(func_of[q]), "descriptor read function");
          check(!fetch_banned[q] || excused, $sformatf(
                "descriptor fetch from queue %0d while barred", q));
          excuse_next_read = 1'b0;
          check(qcfg.func_enable[func_of[q]] || !scrub_done || excused, $sformatf(
                "fetch from queue %0d of disabled function %0d", q, func_of[q]));
          check(scrub_done, "descriptor fetch before the scrub finished");
          fetch_count[q]++;
          fetch_order.push_back(q);
        end
        reads.push_back('{addr: desc_rd.req_addr, func: desc_rd.req_func,
                        due: cycle + read_latency + ($urandom % read_jitter), sent: 0, voided: 1'b0});
        if (reads.size() > max_reads_seen) max_reads_seen = reads.size();
      end
      if (desc_rd.data_valid && desc_rd.data_ready) begin
        desc_rd.data_valid <= 1'b0;
        reads[0].sent++;
        if (reads[0].sent == DESC_WORDS) void'(reads.pop_front());
      end
    end
  end

  // COMPLETION WRITE MODEL
  typedef struct {
    addr_t       addr;
    func_t       func;
    int          words;
    logic [63:0] data[2];
    int          due;
    bit          excused;  // issued before its function's reset
    int          req_stamp;
    int          aw_stamp;  // first data_ready after the request, where the DMA's AW is valid
    int          beat_stamp;
    int          data_due;  // first cycle its words may be taken
  } write_t;

  write_t write_data_wait      [     $];
  write_t write_rsp_wait       [     $];
  bit     write_error          [addr_t];
  int     write_ready_pct = 70;
  int     write_latency = 12;
  int     write_data_delay = 0;  // cycles from a request to its AW, before any word is taken
  int     writes_total = 0;
  bit     write_rsp_hold = 1'b0;  // responses held for the test to drive

  // As the DMA does, a completion write of a function in the set in service is held
  bit write_ready_roll = 1'b0;

  assign cpl_wr.req_ready = write_ready_roll && !(fnrst.valid && fnrst.funcs[cpl_wr.req_func]);

  always @(negedge clk) begin
    if (!rst_n) begin
      write_ready_roll = 1'b0;
      cpl_wr.data_ready = 1'b0;
      cpl_wr.rsp_valid  = 1'b0;
      write_data_wait.delete();
      write_rsp_wait.delete();
    end else begin
      write_ready_roll = (write_data_wait.size() + write_rsp_wait.size() < 8) &&
          (($urandom % 100) < write_ready_pct);
      cpl_wr.data_ready = (($urandom % 100) < write_ready_pct) &&
          !(write_data_wait.size() != 0 && write_data_wait[0].data_due > cycle);
      if (!write_rsp_hold && !cpl_wr.rsp_valid && write_rsp_wait.size() != 0 &&
          write_rsp_wait[0].due <= cycle) begin
        cpl_wr.rsp_valid = 1'b1;
        cpl_wr.rsp_id    = AXI_ID_QM;
        cpl_wr.rsp_err   = write_error.exists(write_rsp_wait[0].addr);
      end
    end
  end

  // INTERRUPT MODEL
  bit irq_pending_model  [NUM_QUEUES];
  int irq_ready_pct = 50;
  int irq_count = 0;

  always @(negedge clk) irq_ready = rst_n && (($urandom % 100) < irq_ready_pct);

  always @(posedge clk) begin
    if (rst_n) begin
      if (cpl_wr.req_valid && cpl_wr.req_ready) begin
        check(cpl_wr.req_bytes == 16 && cpl_wr.req_raw && cpl_wr.req_id == AXI_ID_QM,
              "completion write attributes");
        check(!reset_waiting[cpl_wr.req_func], $sformatf(
              "completion of function %0d taken while its reset waits", cpl_wr.req_func));
        write_data_wait.push_back('{addr: cpl_wr.req_addr, func: cpl_wr.req_func, words: 0,
                                  data: '{64'd0, 64'd0}, due: 0, excused: excuse_next_write,
                                  req_stamp: stamp, aw_stamp: -1, beat_stamp: -1,
                                  data_due: cycle + write_data_delay});
        excuse_next_write = 1'b0;
        writes_total++;
      end

      // The queue manager withdraws a held request on an FLR, and the excuse goes with it
      if (!cpl_wr.req_valid) excuse_next_write = 1'b0;
      if (write_data_wait.size() != 0 && write_data_wait[0].aw_stamp < 0 && cpl_wr.data_ready &&
          stamp > write_data_wait[0].req_stamp) begin
        write_data_wait[0].aw_stamp = stamp;
      end
      if (cpl_wr.data_valid && cpl_wr.data_ready) begin
        check(write_data_wait.size() != 0, "completion data without a request");
        if (write_data_wait.size() != 0) begin
          if (write_data_wait[0].words == 0) write_data_wait[0].beat_stamp = stamp;
          write_data_wait[0].data[write_data_wait[0].words] = cpl_wr.data;
          write_data_wait[0].words++;
          if (write_data_wait[0].words == 2) begin
            write_t w;
            w = write_data_wait.pop_front();
            w.due = cycle + write_latency + ($urandom % 6);
            if (!w.excused) check_completion(w);
            if (!write_error.exists(w.addr)) begin
              memory[w.addr]   = w.data[0];
              memory[w.addr+8] = w.data[1];
            end
            write_rsp_wait.push_back(w);
          end
        end
      end
      if (cpl_wr.rsp_valid && cpl_wr.rsp_ready) begin
        write_t w;
        int     q;
        cpl_wr.rsp_valid <= 1'b0;
        w = write_rsp_wait.pop_front();
        q = queue_of_cq(w.addr);
        if (!w.excused && q >= 0) begin
          if (cpl_wr.rsp_err) begin
            cpl_failed[q] = 1'b1;
            irq_pending_model[q] = 1'b1;
          end else if (irq_on[q]) begin
            irq_pending_model[q] = 1'b1;
          end
        end
      end
      if (irq_valid && irq_ready) begin
        check(irq_pending_model[irq_queue], $sformatf(
              "interrupt of queue %0d with none pending", irq_queue));
        check(irq_func == func_t'(func_of[irq_queue]), "interrupt function");
        irq_pending_model[irq_queue] = 1'b0;
        irq_count++;
      end
    end
  end

  // TAMPER RISE STAGES
  // Stage of the last fetched job in the cycle tamper rises, for the sweep
  int    sweep_entry = -1;  // -1 until the job's fetch decision
  bit    tamper_q = 1'b0;
  string rise_stage = "";
  int    stage_count[string];

  function automatic string stage_of_job();
    int e;
    e = sweep_entry;
    if (e < 0) return "before";
    case (int'(dut.u_table.state[e]))
      0: return (dut.alloc_valid && alloc_stamp == stamp) ? "decision" : "after";
      1: return "queued";
      2: return "fetch";
      3: return dut.dispatch_valid ? "handover" : "dispatch_wait";
      4: return (job.end_valid && int'(job.end_tag) == e) ? "run_end" : "run";
      5: return "done";
      6: begin
        if (int'(dut.u_cpl.state) == 0 || int'(dut.u_cpl.entry) != e) return "response";
        if (int'(dut.u_cpl.state) == 6 && cpl_wr.data_valid) return "offered";
        return "write";
      end
      default: return "dropped";
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tamper_q <= 1'b0;
    end else begin
      tamper_q <= tamper;
      if (dut.alloc_valid) begin
        alloc_stamp = stamp;
        sweep_entry = int'(dut.free_entry);
      end
      if (tamper && !tamper_q) begin
        tamper_rise_stamp = stamp;
        rise_stage = stage_of_job();
        stage_count[rise_stage]++;
      end
    end
  end

  // Completion against the queue's expected ring order
  task automatic check_completion(input write_t w);
    int      q;
    expect_t e;
    int      unread;
    q = queue_of_cq(w.addr);
    check(q >= 0, $sformatf("completion outside every CQ: %h", w.addr));
    if (q < 0) return;
    check(!cpl_failed[q], $sformatf("completion on queue %0d after a completion-write error", q));
    check(pending_cpl[q].size() != 0, $sformatf("completion on queue %0d with none expected", q));
    if (pending_cpl[q].size() == 0) return;
    e = pending_cpl[q].pop_front();

    // TAMPER only if the job was in flight at the rise and its AW request came
    // at the rise or later. Its own status only if its status word went out
    // before the rise. Between the two either may be written.
    if (e.tamper_rule && !e.desc_error) begin
      bit in_flight;
      in_flight = (tamper_rise_stamp >= 0) && (alloc_stamp <= tamper_rise_stamp);
      if (in_flight && tamper_rise_stamp <= w.aw_stamp) e.status = STS_TAMPER;
      else if (!in_flight || w.beat_stamp < tamper_rise_stamp) e.status = status_of(e.tag);
      else if (w.data[0][63:56] == 8'(STS_TAMPER)) e.status = STS_TAMPER;
      else e.status = status_of(e.tag);
    end
    unread = (model_tail[q] - int'(qcfg.cq_head[q]) + size_of[q]) % size_of[q];
    check(unread <= size_of[q] - 2, $sformatf("queue %0d CQ overrun, %0d unread", q, unread));
    check(w.addr == cq_base_of[q] + 16 * model_tail[q], $sformatf(
          "queue %0d completion at %h, expected slot %0d", q, w.addr, model_tail[q]));
    check(w.func == func_t'(func_of[q]), "completion write function");
    check(
        w.data[0] == {8'(e.status), 8'(q), 16'((e.slot + 1) % size_of[q]),
                        e.desc_error ? 32'd0 : 32'(e.tag)},
        $sformatf(
        "queue %0d completion word %h, expected tag %0d status %0d slot %0d",
        q,
        w.data[0],
        e.tag,
        e.status,
        e.slot
        ));
    check(w.data[1] == {7'd0, model_phase[q], 56'd0}, $sformatf(
          "queue %0d phase word %h, expected phase %0d", q, w.data[1], model_phase[q]));
    check(e.desc_error || ended.exists(e.tag) || (e.tamper_rule && e.status == STS_TAMPER),
          $sformatf("completion of tag %0d before its end", e.tag));
    model_tail[q] = (model_tail[q] + 1) % size_of[q];
    if (model_tail[q] == 0) model_phase[q] = !model_phase[q];
    written[q]++;
  endtask

  // DISPATCHER MODEL
  typedef struct {
    int    tag;
    int    queue;
    func_t func;
    int    due;
    bit    held;
  } running_t;

  running_t running              [job_t];
  int       job_ready_pct = 60;
  int       end_delay_max = 30;
  bit       hold_ends = 1'b0;
  int       dispatched_total = 0;
  bit       reuse_barred         [job_t];

  always @(negedge clk) begin
    if (!rst_n) begin
      job.job_ready = 1'b0;
      job.end_valid = 1'b0;
      running.delete();
    end else begin
      job.job_ready = ($urandom % 100) < job_ready_pct;
      if (!job.end_valid) begin
        foreach (running[t]) begin
          if (!running[t].held && running[t].due <= cycle) begin
            job.end_valid  = 1'b1;
            job.end_tag    = t;
            job.end_status = status_of(running[t].tag);
            break;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (job.job_valid && job.job_ready) begin
        desc_t d;
        int    q;
        int    tag;
        addr_t addr;
        d   = job.job_desc;
        q   = int'(job.job_queue);
        tag = int'(d.tag);
        check(!running.exists(job.job_tag), $sformatf("job tag %0d dispatched twice", job.job_tag));
        check(!reuse_barred.exists(job.job_tag), $sformatf(
              "job tag %0d reused before the reset ended", job.job_tag));
        check(job.job_func == func_t'(func_of[q]), "job function");
        check(!(fnrst.valid && fnrst.funcs[job.job_func]), "job of a function in reset dispatched");
        check(pending_disp[q].size() != 0 && pending_disp[q][0] == tag, $sformatf(
              "queue %0d dispatched tag %0d out of order", q, tag));
        if (pending_disp[q].size() != 0) void'(pending_disp[q].pop_front());
        addr = sq_base_of[q] + 64 * (int'(d.slot));
        for (int w = 1; w < DESC_WORDS; w++) begin
          check(job.job_desc[64*w+:64] == {32'(tag), 8'(w), 24'(q)}, $sformatf(
                "descriptor word %0d of tag %0d", w, tag));
        end
        running[job.job_tag] = '{
            tag: tag,
            queue: q,
            func: job.job_func,
            due: cycle + 1 + ($urandom % end_delay_max),
            held: hold_ends
        };
        dispatched_total++;
      end
      if (job.end_valid) begin
        check(job.end_ready, "end stream not ready");
        ended[running[job.end_tag].tag] = 1'b1;
        running.delete(job.end_tag);
        job.end_valid <= 1'b0;
      end
    end
  end

  task automatic release_ends();
    foreach (running[t]) begin
      running[t].held = 1'b0;
      running[t].due  = cycle;
    end
  endtask

  // FUNCTION RESET DRIVER
  int ack_count = 0;
  int worst_ack = 0;

  always @(posedge clk) if (rst_n && fnrst.ack) ack_count++;

  task automatic function_reset(input int func, input bit all, input bit flr,
                                input int hold_cycles = 50);
    logic [NUM_FUNCS-1:0] funcs;
    funcs = all ? '1 : (64'd1 << func);
    reset_set(funcs, flr ? funcs : '0, hold_cycles);
  endtask

  // One set on the reset bus: flr marks the functions reset by FLR, the rest are disables.
  // Fetch enables of disabled_funcs fall with valid, as the register block drives them.
  // The set is raised at the next negedge, or at this one with at_once.
  task automatic reset_set(input logic [NUM_FUNCS-1:0] funcs, input logic [NUM_FUNCS-1:0] flr,
                           input int hold_cycles = 50, input logic [NUM_FUNCS-1:0] disabled_funcs = '0,
                           input bit at_once = 1'b0);
    int start_cycle;
    int acks;
    bit all;
    all = (flr[0] == 1'b1);
    if (!at_once) @(negedge clk);
    qcfg.func_enable = qcfg.func_enable & ~disabled_funcs;
    fnrst.valid = 1'b1;
    fnrst.funcs = all ? '1 : funcs;
    fnrst.flr   = all ? '1 : flr;
    fnrst.all   = all;
    reset_waiting = reset_waiting & ~fnrst.funcs;
    acks        = ack_count;
    start_cycle = cycle;
    if (all) begin
      funcs = '1;
      flr   = '1;
    end

    // Other units drop the set's work at the same moment
    foreach (running[t]) begin
      if (funcs[running[t].func]) begin
        reuse_barred[t] = 1'b1;
        running.delete(t);
      end
    end
    foreach (reads[i]) if (void_on_reset && funcs[reads[i].func]) reads[i].voided = 1'b1;
    /*verilator unroll_disable*/
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (size_of[q] != 0 && funcs[func_of[q]]) begin
        if (flr[func_of[q]]) begin
          qcfg.enable[q]  = 1'b0;
          qcfg.sq_tail[q] = '0;
          qcfg.cq_head[q] = '0;
          pending_cpl[q].delete();
          pending_disp[q].delete();
          host_tail[q]   = 0;
          model_tail[q]  = 0;
          model_phase[q] = 1'b1;
          cpl_failed[q]  = 1'b0;
        end
        fetch_banned[q] = 1'b1;
        irq_pending_model[q] = irq_valid && irq_queue == queue_t'(q);
      end
    end
    foreach (write_data_wait[i]) begin
      int q;
      q = queue_of_cq(write_data_wait[i].addr);
      if (q >= 0 && funcs[func_of[q]]) write_data_wait[i].excused = 1'b1;
    end
    foreach (write_rsp_wait[i]) begin
      int q;
      q = queue_of_cq(write_rsp_wait[i].addr);
      if (q >= 0 && funcs[func_of[q]]) write_rsp_wait[i].excused = 1'b1;
    end
    if (desc_rd.req_valid) begin
      int q;
      q = queue_of_sq(desc_rd.req_addr);
      if (q >= 0 && funcs[func_of[q]]) excuse_next_read = 1'b1;
    end
    if (cpl_wr.req_valid) begin
      int q;
      q = queue_of_cq(cpl_wr.req_addr);
      if (q >= 0 && funcs[func_of[q]]) excuse_next_write = 1'b1;
    end

    while (ack_count == acks && cycle - start_cycle < 2000) @(negedge clk);
    check(ack_count == acks + 1, "no reset acknowledge");
    check(cycle - start_cycle < 20, $sformatf(
          "reset acknowledge after %0d cycles", cycle - start_cycle));
    if (cycle - start_cycle > worst_ack) worst_ack = cycle - start_cycle;
    repeat (hold_cycles) @(negedge clk);
    check(ack_count == acks + 1, "more than one reset acknowledge");
    fnrst.valid = 1'b0;
    reuse_barred.delete();
    @(negedge clk);
  endtask

  // COMMON STEPS
  task automatic reset_dut_steps();
    @(negedge clk);
    rst_n = 1'b0;
    tamper = 1'b0;
    fnrst.valid = 1'b0;
    fnrst.funcs = '0;
    fnrst.all = 1'b0;
    fnrst.flr = '0;
    clear_config();
    read_error.delete();
    write_error.delete();
    reuse_barred.delete();
    excuse_next_write = 1'b0;
    excuse_next_read  = 1'b0;
    reset_waiting     = '0;
    tamper_rule_on    = 1'b0;
    tamper_rise_stamp = -1;
    alloc_stamp       = -1;
    /*verilator unroll_disable*/
    for (int q = 0; q < NUM_QUEUES; q++) irq_pending_model[q] = 1'b0;
    hold_ends = 1'b0;
    write_rsp_hold = 1'b0;
    void_on_reset = 1'b0;
    dispatched_total = 0;
    irq_count = 0;
    writes_total = 0;
    max_reads_seen = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    scrub_done = 1'b1;
    @(negedge clk);
  endtask

  int resets_asked = 0;
  int resets_done = 0;

  initial begin
    forever begin
      wait (resets_asked != resets_done);
      reset_dut_steps();
      resets_done++;
    end
  end

  task automatic reset_dut();
    resets_asked++;
    wait (resets_done == resets_asked);
  endtask

  // Wait until every submitted job of the listed queues has its completion and the queue is IDLE
  task automatic drain_steps(input string what, input int limit);
    int start_cycle;
    bit busy;
    start_cycle = cycle;
    do begin
      @(negedge clk);
      busy = 1'b0;
      /*verilator unroll_disable*/
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (size_of[q] != 0 && qcfg.enable[q] && !cpl_failed[q] &&
            (pending_cpl[q].size() != 0 || !qcfg.idle[q]))
          busy = 1'b1;
      end
      if (irq_valid || cpl_wr.rsp_valid || write_rsp_wait.size() != 0) busy = 1'b1;
    end while (busy && cycle - start_cycle < limit);
    check(!busy, $sformatf("%s did not drain in %0d cycles", what, limit));
    repeat (20) @(negedge clk);
    /*verilator unroll_disable*/
    for (int q = 0; q < NUM_QUEUES; q++) begin
      check(!irq_pending_model[q], $sformatf("interrupt of queue %0d never sent", q));
    end
  endtask

  string drain_what;
  int drain_limit;
  int drains_asked = 0;
  int drains_done = 0;

  initial begin
    forever begin
      wait (drains_asked != drains_done);
      drain_steps(drain_what, drain_limit);
      drains_done++;
    end
  end

  task automatic drain(input string what, input int limit = 20000);
    drain_what = what;
    drain_limit = limit;
    drains_asked++;
    wait (drains_done == drains_asked);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  `include "tb_qm_tests.svh"

  initial begin
    clear_config();
    run_tests();
    $finish;
  end

  initial begin
    #(2 * TIMEOUT_CYCLES * 10);
    $display("TEST qm_timeout FAIL simulation did not finish");
    $finish;
  end

endmodule
