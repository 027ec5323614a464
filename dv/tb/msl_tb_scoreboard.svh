// PER-QUEUE SCOREBOARD STATE
class msl_tb_qstate;
  int queue;
  bit active;
  int func;
  bit [63:0] sq_base;
  bit [63:0] cq_base;
  int size;
  bit irq_enable;
  int cq_tail;  // next completion index expected
  bit phase = 1;
  int head_acked;  // CQ head the block may rely on
  int tail_acked;  // SQ tail the block may rely on
  int fetch_next;  // next SQ slot expected to be fetched
  msl_tb_job jobs[$];  // fetched or not, in ring order
  bit cpl_error;
  longint cpl_error_cycle;
  int dropped;
  int written_after_error;
  bit irq_pending;
  bit irq_optional;
  longint last_cpl_b_cycle = -1;
  int completions;
  int irqs;
  bit flr_frozen;  // completions of this queue may end early
  longint frozen_cycle = -1;

  function void freeze(longint cycle);
    flr_frozen   = 1;
    frozen_cycle = cycle;
  endfunction

  function void ring_reset();
    cq_tail = 0;
    phase = 1;
    head_acked = 0;
    tail_acked = 0;
    fetch_next = 0;
    cpl_error = 0;
    dropped = 0;
    written_after_error = 0;
    irq_pending = 0;
    irq_optional = 0;
    flr_frozen = 0;
    frozen_cycle = -1;
  endfunction
endclass

// SCOREBOARD
class msl_tb_scoreboard;
  msl_tb_axi_mem mem;
  msl_tb_endpoint ep;
  msl_tb_entropy ent;
  msl_tb_axil axil;  // register reads are searched for key words too
  msl_tb_qstate qs[64];
  msl_tb_job all_jobs[$];
  msl_tb_job fetch_order[$];
  int next_entropy_job;
  int entropy_base;  // consumed words before the last reset
  bit entropy_resync;
  bit [255:0] secrets[$];
  bit secret_window[bit [63:0]];  // every 8-byte run of every secret, both byte orders
  bit [7:0] wdata_tail[$];  // last bytes of the W stream
  int entropy_searched;  // consumed entropy words already in secret_window
  bit [7:0] entropy_tail[$];
  int completions;
  int sign_checked;
  string sig_lines[$];

  function new(msl_tb_axi_mem mem, msl_tb_endpoint ep, msl_tb_entropy ent);
    this.mem = mem;
    this.ep  = ep;
    this.ent = ent;
    for (int q = 0; q < 64; q++) begin
      qs[q] = new();
      qs[q].queue = q;
    end
  endfunction

  function void reset();
    for (int q = 0; q < 64; q++) begin
      foreach (qs[q].jobs[i]) qs[q].jobs[i].dropped = 1;
      qs[q].jobs.delete();
      qs[q].active = 0;
      qs[q].ring_reset();
    end
    fetch_order.delete();
    next_entropy_job = 0;
    entropy_base = ent.consumed.size();
    window_claimed.delete();
  endfunction

  // KEY SEARCH
  // A window of 8 bytes, 64 bits, keeps chance matches negligible: with about
  // 10^6 secret windows and 10^7 bytes written in a long run the expected count
  // of chance hits is near 10^-6. Windows with fewer than 12 or more than 52 one
  // bits are not searched, since zero padding and all-ones fill hold them. A
  // random window is dropped with a probability of 10^-7.
  localparam int KEY_WINDOW = 8;

  static function bit searchable(bit [63:0] window);
    int ones = $countones(window);
    return ones >= 12 && ones <= 52;
  endfunction

  // bytes in address order, most significant first for the big-endian operands
  function void add_secret_bytes(byte_queue_t bytes);
    for (int i = 0; i + KEY_WINDOW <= bytes.size(); i++) begin
      bit [63:0] forward;
      bit [63:0] backward;
      for (int k = 0; k < KEY_WINDOW; k++) forward[8*(KEY_WINDOW-1-k)+:8] = bytes[i+k];
      backward = {<<8{forward}};
      if (searchable(forward)) begin
        secret_window[forward]  = 1;
        secret_window[backward] = 1;
      end
    end
  endfunction

  function void add_secret_field(bit [63:0] addr, int length);
    byte_queue_t bytes;
    for (int i = 0; i < length; i++) bytes.push_back(mem.peek(addr + 64'(i)));
    add_secret_bytes(bytes);
  endfunction

  function void add_secret(bit [255:0] d);
    byte_queue_t bytes;
    secrets.push_back(d);
    for (int i = 31; i >= 0; i--) bytes.push_back(d[8*i+:8]);
    add_secret_bytes(bytes);
    if (axil != null) begin
      for (int i = 0; i < 8; i++) begin
        bit [31:0] word = d[32*i+:32];
        int ones = $countones(word);
        if (ones >= 8 && ones <= 24) axil.secret_words.push_back(word);
      end
    end
  endfunction

  // The secret fields of a job's input buffer, by the operand tables of the
  // specification. A slot key was taken at its KEY_LOAD.
  function void add_job_secrets(msl_pkg::desc_t desc);
    int field = msl_tb_model::field_bytes(desc.size);
    int half = field / 2;
    bit inline_key = !desc.key_in_slot;
    if (!msl_tb_model::size_valid(desc.opcode, desc.size)) return;
    if (desc.in_len != 32'(msl_tb_model::in_len(desc.opcode, desc.size, desc.key_in_slot))) return;
    case (desc.opcode)
      8'h01, 8'h05: if (inline_key) add_secret_field(desc.in_addr + 64'(field), field);
      8'h03: if (inline_key) add_secret_field(desc.in_addr, field);
      8'h04: if (inline_key) add_secret_field(desc.in_addr + 64'(2 * field), field);
      8'h08: begin
        if (!msl_tb_model::is_rsa(desc.size)) add_secret_field(desc.in_addr, field);
        else
          for (int v = 0; v < 5; v++)
          add_secret_field(desc.in_addr + 64'(field + 4 + v * half), half);
      end
      default: ;
    endcase
  endfunction

  // Every entropy word is a nonce seed or a blinding word, and the words of
  // one job are staged side by side, so the stream is searched as one secret.
  function void add_entropy_secrets();
    while (entropy_searched < ent.consumed.size()) begin
      bit [63:0] word = ent.consumed[entropy_searched];
      byte_queue_t bytes = entropy_tail;
      for (int k = 0; k < 8; k++) bytes.push_back(word[8*k+:8]);
      add_secret_bytes(bytes);
      entropy_tail = bytes[bytes.size()-(KEY_WINDOW-1):$];
      entropy_searched++;
    end
  endfunction

  function msl_tb_qstate queue_of_cq(bit [63:0] addr);
    for (int q = 0; q < 64; q++) begin
      if (qs[q].active && addr >= qs[q].cq_base && addr < qs[q].cq_base + 64'(16 * qs[q].size))
        return qs[q];
    end
    return null;
  endfunction

  function msl_tb_qstate queue_of_sq(bit [63:0] addr);
    for (int q = 0; q < 64; q++) begin
      if (qs[q].active && addr >= qs[q].sq_base && addr < qs[q].sq_base + 64'(64 * qs[q].size))
        return qs[q];
    end
    return null;
  endfunction

  // oldest job of a queue still waiting for its completion
  function msl_tb_job oldest(msl_tb_qstate st);
    foreach (st.jobs[i]) begin
      if (!st.jobs[i].done && !st.jobs[i].dropped) return st.jobs[i];
    end
    return null;
  endfunction

  function void step(longint cycle);
    while (mem.ar_events.size() > 0) on_read(mem.ar_events.pop_front(), cycle);
    while (mem.aw_events.size() > 0) on_write_request(mem.aw_events.pop_front(), cycle);
    while (mem.wbeat_events.size() > 0) on_write_beat(mem.wbeat_events.pop_front());
    while (mem.applied.size() > 0) on_write_done(mem.applied.pop_front(), cycle);
    while (ep.irq_events.size() > 0) on_irq(ep.irq_events.pop_front());
  endfunction

  // DESCRIPTOR FETCHES AND STAGING READS
  function void on_read(msl_tb_burst b, longint cycle);
    msl_tb_qstate st;
    if (b.id != 0) begin
      foreach (fetch_order[i]) begin
        msl_tb_job job = fetch_order[i];
        if (!job.done && !job.dropped && job.first_stage_cycle < 0 && b.addr + 64'((b.len + 1) * 16) > job.desc.in_addr &&
            b.addr < job.desc.in_addr + 64'(job.desc.in_len)) begin
          job.first_stage_cycle = cycle;
          job.stage_id = int'(b.id);
          break;
        end
      end
      return;
    end
    st = queue_of_sq(b.addr);
    if (st == null) return;
    // Any burst shape is legal; a slot counts as fetched by the burst that
    // reads its first byte.
    for (bit [63:0] offset = 0; offset < 64'((b.len + 1) * 16); offset += 16) begin
      bit [63:0] addr = b.addr + offset;
      if (addr[5:0] == 0 && addr < st.sq_base + 64'(64 * st.size))
        on_fetch(st, int'((addr - st.sq_base) >> 6), b, cycle);
    end
  endfunction

  function void on_fetch(msl_tb_qstate st, int index, msl_tb_burst b, longint cycle);
    msl_tb_job job = null;
    if (index != st.fetch_next)
      msl_tb_report::error(
          $sformatf("queue %0d fetched SQ slot %0d, expected %0d", st.queue, index, st.fetch_next));
    if (st.tail_acked == st.fetch_next)
      msl_tb_report::error(
          $sformatf(
          "queue %0d fetched SQ slot %0d beyond its tail %0d", st.queue, index, st.tail_acked));
    if (st.cpl_error && cycle > st.cpl_error_cycle + 8)
      msl_tb_report::error($sformatf("queue %0d fetched after a completion-write error", st.queue));
    if (ep.sets.holds(st.func, b.shown_cycle, FETCH_SLACK))
      msl_tb_report::error($sformatf(
                           "queue %0d fetched SQ slot %0d while a reset of function %0d waits or is in service",
                           st.queue,
                           index,
                           st.func
                           ));
    st.fetch_next = (index + 1) % st.size;
    foreach (st.jobs[i]) begin
      if (st.jobs[i].index == index && !st.jobs[i].fetched && !st.jobs[i].done) begin
        job = st.jobs[i];
        break;
      end
    end
    if (job == null) begin
      msl_tb_report::error(
          $sformatf("queue %0d fetched SQ slot %0d with no descriptor submitted", st.queue, index));
      return;
    end
    job.fetched = 1;
    job.fetch_cycle = cycle;
    add_job_secrets(job.desc);
    fetch_order.push_back(job);
    if (job.is_sign && job.allows(8'h00) && b.resp == 0) begin
      job.entropy_index = entropy_base + 6 * next_entropy_job;
      next_entropy_job++;
    end
  endfunction

  // Cycles from a reset request to the last descriptor read it may still let
  // out, for a fetch decided in the cycle the request arrived
  localparam int FETCH_SLACK = 8;

  // COMPLETION AND RESULT WRITES
  function void on_write_request(msl_tb_burst b, longint cycle);
    msl_tb_qstate st;
    if (b.id != 0) begin
      foreach (fetch_order[i]) begin
        msl_tb_job job = fetch_order[i];
        if (!job.done && job.first_result_cycle < 0 && b.addr + 64'((b.len + 1) * 16) > job.desc.out_addr &&
            b.addr < job.desc.out_addr + 64'(job.desc.out_len)) begin
          job.first_result_cycle = cycle;
          add_nonce(job);
          break;
        end
      end
      return;
    end
    st = queue_of_cq(b.addr);
    if (st == null) begin
      msl_tb_report::error($sformatf("ID 0 write outside every completion ring: %s", b.describe()));
      return;
    end
    if (ep.sets.holds(st.func, b.shown_cycle, 1))
      msl_tb_report::error($sformatf(
                           "queue %0d completion write begun while a reset of function %0d waits or is in service",
                           st.queue,
                           st.func
                           ));
    begin
      msl_tb_job job = oldest(st);
      if (b.len != 0)
        msl_tb_report::error($sformatf("completion write of more than one beat: %s", b.describe()));
      if (job == null) return;
      job.cpl_aw_cycle = cycle;
      if (job.desc.out_len != 0) begin
        foreach (mem.wr_outstanding[i]) begin
          msl_tb_burst w = mem.wr_outstanding[i];
          if (w != b && w.addr + 64'((w.len + 1) * 16) > job.desc.out_addr &&
              w.addr < job.desc.out_addr + 64'(job.desc.out_len))
            msl_tb_report::error(
                $sformatf(
                "completion of %s issued before its result write got its response", job.describe()
                ));
        end
      end
    end
  endfunction

  // The P-256 nonce k of a sign, once its six words have been taken
  function void add_nonce(msl_tb_job job);
    msl_ossl_pkg::p256_seed_t words;
    msl_ossl_pkg::p256_t k;
    if (!job.is_sign || job.entropy_index < 0 || job.entropy_index + 6 > ent.consumed.size()) return;
    for (int i = 0; i < 5; i++) words[i] = ent.consumed[job.entropy_index+i];
    if (msl_ossl_pkg::p256_nonce(words, k) == 0) add_secret(k);
  endfunction

  // W data is searched as one byte stream, so a window across two beats or
  // two bursts is found as well.
  function void on_write_beat(msl_tb_burst wb);
    bit [127:0] data = wb.data[0];
    byte_queue_t bytes = wdata_tail;
    add_entropy_secrets();
    for (int k = 0; k < 16; k++) bytes.push_back(data[8*k+:8]);
    for (int i = 0; i + KEY_WINDOW <= bytes.size(); i++) begin
      bit [63:0] window;
      for (int k = 0; k < KEY_WINDOW; k++) window[8*(KEY_WINDOW-1-k)+:8] = bytes[i+k];
      if (secret_window.exists(window)) begin
        msl_tb_report::error($sformatf("AXI write data %h carries secret bytes %h", data, window));
        break;
      end
    end
    wdata_tail = bytes[bytes.size()-(KEY_WINDOW-1):$];
  endfunction

  function void on_write_done(msl_tb_burst b, longint cycle);
    msl_tb_qstate st;
    if (b.id != 0) return;
    st = queue_of_cq(b.addr);
    if (st == null) return;
    if (b.resp != 0) begin
      msl_tb_job job = oldest(st);
      msl_tb_report::info(
          $sformatf("queue %0d completion write at %h got response %0d", st.queue, b.addr, b.resp));
      if (job != null) begin
        job.done = 1;
        job.dropped = 1;
      end
      st.cpl_error = 1;
      st.cpl_error_cycle = cycle;
      st.cq_tail = (st.cq_tail + 1) % st.size;
      if (st.cq_tail == 0) st.phase = !st.phase;
      st.irq_pending = 1;
      return;
    end
    // An issued completion write of a function in reset may go out with no
    // byte enabled, which leaves the ring as it was.
    if (st.flr_frozen && b.strb[0] == 16'h0) begin
      msl_tb_report::info($sformatf(
                          "queue %0d completion write at %h with WSTRB 0", st.queue, b.addr));
      return;
    end
    check_completion(st, b, cycle);
  endfunction

  function void check_completion(msl_tb_qstate st, msl_tb_burst b, longint cycle);
    msl_pkg::cpl_t cpl;
    int index = int'((b.addr - st.cq_base) >> 4);
    msl_tb_job job;
    int used;
    cpl = msl_pkg::cpl_t'(b.data[0]);
    if (b.strb[0] != 16'hFFFF)
      msl_tb_report::error($sformatf("completion written with WSTRB %h", b.strb[0]));
    if (index != st.cq_tail)
      msl_tb_report::error(
          $sformatf(
          "queue %0d completion written to CQ slot %0d, expected %0d", st.queue, index, st.cq_tail
          ));
    used = (index - st.head_acked + st.size) % st.size;
    if (used >= st.size - 1)
      msl_tb_report::error($sformatf(
                           "queue %0d completion overwrote unread CQ slot %0d (head %0d)",
                           st.queue,
                           index,
                           st.head_acked
                           ));
    if (cpl.phase != st.phase)
      msl_tb_report::error($sformatf(
                           "queue %0d completion slot %0d phase %0d, expected %0d",
                           st.queue,
                           index,
                           cpl.phase,
                           st.phase
                           ));
    if (cpl.rsvd != 0 || cpl.rsvd_phase != 0)
      msl_tb_report::error(
          $sformatf("queue %0d completion reserved bytes not zero: %h", st.queue, b.data[0]));
    if (int'(cpl.queue_num) != st.queue)
      msl_tb_report::error(
          $sformatf("completion in ring of queue %0d names queue %0d", st.queue, cpl.queue_num));
    st.cq_tail = (index + 1) % st.size;
    if (st.cq_tail == 0) st.phase = !st.phase;
    st.completions++;
    completions++;
    st.last_cpl_b_cycle = cycle;
    if (st.irq_enable && !st.flr_frozen) begin
      if (st.irq_pending) st.irq_optional = 0;
      st.irq_pending = 1;
    end

    job = oldest(st);
    if (st.flr_frozen) job = kept_job(st, cpl);
    if (st.cpl_error) st.written_after_error++;
    if (job == null) begin
      msl_tb_report::error($sformatf(
                           "queue %0d completion (tag %h status %s) with no job outstanding",
                           st.queue,
                           cpl.tag,
                           status_name(
                               cpl.status
                           )
                           ));
      return;
    end
    job.done = 1;
    job.status = cpl.status;
    job.cpl_cycle = cycle;
    if (!job.fetched)
      msl_tb_report::error($sformatf(
                           "completion of %s before its descriptor was read", job.describe()));
    if (job.cpl_rule == msl_tb_job::CPL_FORBIDDEN)
      msl_tb_report::error($sformatf("completion written for dropped %s", job.describe()));
    if (int'(cpl.sq_head) != (job.index + 1) % st.size)
      msl_tb_report::error($sformatf(
                           "queue %0d completion SQ_HEAD %0d, expected %0d for %s",
                           st.queue,
                           cpl.sq_head,
                           (job.index + 1) % st.size,
                           job.describe()
                           ));
    if (!job.allows(cpl.status))
      msl_tb_report::error($sformatf(
                           "%s completed %s, expected %s",
                           job.describe(),
                           status_name(
                               cpl.status
                           ),
                           job.allowed_names()
                           ));
    if (cpl.tag != ((cpl.status == 8'h08) ? 32'h0 : job.desc.tag))
      msl_tb_report::error($sformatf("%s completion tag %h", job.describe(), cpl.tag));
    if (job.is_sign && cpl.status == 8'h00) check_signature(job);
  endfunction

  // A queue whose function is being reset or disabled may leave out the
  // completions of dropped jobs, so a completion is matched by its tag. The
  // older jobs it passes were dropped, which only a job that may go without a
  // completion can be.
  function msl_tb_job kept_job(msl_tb_qstate st, msl_pkg::cpl_t cpl);
    msl_tb_job match = null;
    foreach (st.jobs[i]) begin
      if (st.jobs[i].done || st.jobs[i].dropped) continue;
      if (cpl.status != 8'h08 && st.jobs[i].desc.tag == cpl.tag) begin
        match = st.jobs[i];
        break;
      end
    end
    if (match == null) return oldest(st);
    foreach (st.jobs[i]) begin
      if (st.jobs[i] == match) break;
      if (st.jobs[i].done || st.jobs[i].dropped) continue;
      if (st.jobs[i].cpl_rule == msl_tb_job::CPL_REQUIRED)
        msl_tb_report::error($sformatf(
                             "queue %0d completion of %s passes %s, which must complete",
                             st.queue,
                             match.describe(),
                             st.jobs[i].describe()
                             ));
      st.jobs[i].dropped = 1;
    end
    return match;
  endfunction

  // SIGNATURES
  function void check_signature(msl_tb_job job);
    job.r = mem.peek_be(job.desc.out_addr, 32);
    job.s = mem.peek_be(job.desc.out_addr + 64'd32, 32);
    job.result_checked = 1;
    sign_checked++;
    sig_lines.push_back($sformatf("%h %h %h %h %h", job.qx, job.qy, job.e, job.r, job.s));
    check_sign_value(job);
  endfunction

  // The nonce comes from the job's own six entropy words, so the signature is
  // predicted exactly. Without exact_nonce only its validity is checked.
  // With nonce_search a job whose expected words do not give its signature
  // is matched against every unclaimed run of six consumed words, because a
  // job dropped by a reset may have taken words of its own.
  bit exact_nonce = 1;
  bit nonce_search = 0;
  bit window_claimed[int];
  int nonce_searched;

  function bit window_signs(msl_tb_job job, int index);
    msl_ossl_pkg::p256_seed_t words;
    msl_ossl_pkg::p256_t k, r, s;
    if (index < entropy_base || index + 6 > ent.consumed.size()) return 0;
    for (int i = 0; i < 5; i++) words[i] = ent.consumed[index+i];
    void'(msl_ossl_pkg::p256_nonce(words, k));
    if (msl_ossl_pkg::p256_sign(job.d, job.e, k, r, s) != 0) return 0;
    return r == job.r && s == job.s;
  endfunction

  function bit window_free(int index);
    for (int i = index - 5; i <= index + 5; i++) if (window_claimed.exists(i)) return 0;
    return 1;
  endfunction

  function void check_sign_value(msl_tb_job job);
    msl_ossl_pkg::p256_seed_t words;
    msl_ossl_pkg::p256_t k, r, s;
    int index = job.entropy_index;
    if (msl_ossl_pkg::p256_verify(job.qx, job.qy, job.e, job.r, job.s) != 1)
      msl_tb_report::error($sformatf(
                           "%s signature (%h, %h) does not verify", job.describe(), job.r, job.s));
    if (!exact_nonce) return;
    if (nonce_search) begin
      if (index >= 0 && window_free(index) && window_signs(job, index)) begin
        window_claimed[index] = 1;
        return;
      end
      for (int i = entropy_base; i + 6 <= ent.consumed.size(); i++) begin
        if (window_free(i) && window_signs(job, i)) begin
          window_claimed[i] = 1;
          job.entropy_index = i;
          nonce_searched++;
          return;
        end
      end
      msl_tb_report::error($sformatf(
                           "%s signature (%h, %h) comes from no unclaimed run of six entropy words",
                           job.describe(),
                           job.r,
                           job.s
                           ));
      return;
    end
    if (index < 0 || index + 6 > ent.consumed.size()) begin
      msl_tb_report::error($sformatf(
                           "%s completed without six entropy words of its own (index %0d, %0d consumed)",
                           job.describe(),
                           index,
                           ent.consumed.size()
                           ));
      return;
    end
    for (int i = 0; i < 5; i++) words[i] = ent.consumed[index+i];
    void'(msl_ossl_pkg::p256_nonce(words, k));
    if (msl_ossl_pkg::p256_sign(job.d, job.e, k, r, s) != 0) begin
      msl_tb_report::error($sformatf("%s reference sign reports a zero result", job.describe()));
      return;
    end
    if (r != job.r || s != job.s)
      msl_tb_report::error($sformatf(
                           "%s signature (%h, %h), expected (%h, %h) from entropy words %0d..%0d",
                           job.describe(),
                           job.r,
                           job.s,
                           r,
                           s,
                           index,
                           index + 5
                           ));
  endfunction

  // INTERRUPTS
  function void on_irq(msl_tb_irq irq);
    msl_tb_qstate st = qs[irq.queue];
    if (irq.func != st.func)
      msl_tb_report::error(
          $sformatf(
          "interrupt of queue %0d carries function %0d, bound to %0d", irq.queue, irq.func, st.func
          ));
    if (st.flr_frozen && st.frozen_cycle >= 0 && irq.cycle > st.frozen_cycle + 4)
      msl_tb_report::error($sformatf(
                           "interrupt of queue %0d after its function was reset", irq.queue));
    else if (!st.irq_pending && !(irq.cycle - st.last_cpl_b_cycle <= 2))
      msl_tb_report::error($sformatf("interrupt of queue %0d with nothing pending", irq.queue));
    // A completion in the same cycle as the handshake may or may not pend again.
    st.irq_optional = (st.last_cpl_b_cycle >= irq.cycle - 1);
    st.irq_pending  = 0;
    st.irqs++;
  endfunction

  // END OF TEST
  function void final_checks();
    for (int q = 0; q < 64; q++) begin
      msl_tb_qstate st = qs[q];
      if (st.irq_pending && !st.irq_optional && st.active)
        msl_tb_report::error($sformatf("queue %0d interrupt pending but never sent", q));
      foreach (st.jobs[i]) begin
        msl_tb_job job = st.jobs[i];
        if (!job.done && !job.dropped && job.cpl_rule == msl_tb_job::CPL_REQUIRED)
          msl_tb_report::error($sformatf(
                               "no completion for %s (fetched %0d)", job.describe(), job.fetched));
      end
    end
  endfunction
endclass
