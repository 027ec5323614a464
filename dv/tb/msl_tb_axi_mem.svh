// AXI BURST RECORD
class msl_tb_burst;
  bit                  is_write;
  int unsigned         seq;
  longint              accept_cycle;
  longint              shown_cycle;
  longint              data_cycle;
  longint              ready_cycle;
  longint              done_cycle;
  bit          [  3:0] id;
  bit          [ 63:0] addr;
  int                  len;  // beats minus one
  bit          [  2:0] size;
  bit          [  1:0] burst;
  int                  user;
  bit          [  1:0] resp;
  int                  beat;
  int                  stalled;
  bit          [127:0] data                    [$];
  bit          [ 15:0] strb                    [$];
  longint              shown                   [$];  // cycle each W beat first went valid

  function string describe();
    return $sformatf("%s id=%0d addr=%h len=%0d user=%0d", is_write ? "AW" : "AR", id, addr, len,
                     user);
  endfunction
endclass

// ERROR INJECTION RULE
class msl_tb_err_rule;
  bit [63:0] lo;
  bit [63:0] hi;  // exclusive
  bit [ 1:0] resp;
  bit        on_read;
  bit        on_write;
  int        uses;  // remaining matches, negative for no limit
endclass

// AXI4 MEMORY SLAVE
class msl_tb_axi_mem;
  virtual msl_tb_if vif;
  msl_tb_rng rng;

  // knobs
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_gap_pct = 0;
  int unsigned b_gap_pct = 0;
  int unsigned rd_lat_min = 4;
  int unsigned rd_lat_max = 4;
  int unsigned wr_lat_min = 2;
  int unsigned wr_lat_max = 2;
  bit reorder = 0;
  bit check_owner = 1;
  // With a bound set, every burst is answered about as late as a memory with
  // that bound may answer. A read's last beat and a write's response come
  // that many cycles after AxVALID, and a write adds the cycles it waited for
  // beats the block had not yet offered.
  int unsigned bound = 0;
  bit trace;

  // contents
  bit [7:0] mem[bit [63:0]];
  msl_tb_err_rule rules[$];
  msl_tb_err_rule slow_rules[$];  // uses holds the extra read latency
  msl_tb_err_rule slow_wr_rules[$];  // uses holds the extra write response latency

  // traffic state
  msl_tb_burst rd_q[16][$];
  msl_tb_burst b_q[16][$];
  msl_tb_burst w_wait[$];  // AW accepted, data incomplete
  bit [127:0] w_orphan_data[$];
  bit [15:0] w_orphan_strb[$];
  bit w_orphan_last[$];
  longint w_orphan_shown[$];
  msl_tb_burst wr_outstanding[$];
  int outstanding_rd;
  int outstanding_wr;
  int max_rd_seen;
  int max_wr_seen;
  int unsigned seq;
  msl_tb_burst r_cur;
  msl_tb_burst b_cur;
  bit r_valid;
  bit b_valid;

  // observations for the scoreboard, drained every cycle
  msl_tb_burst ar_events[$];
  msl_tb_burst aw_events[$];
  msl_tb_burst applied[$];
  msl_tb_burst wbeat_events[$];  // one entry per W beat with a single data word

  // request log for constant-time comparisons
  msl_tb_burst log[$];
  bit logging = 1;

  // sampled handshakes
  bit ar_fire, aw_fire, w_fire, r_fire, b_fire;
  bit [3:0] s_arid, s_awid;
  bit [63:0] s_araddr, s_awaddr;
  bit [7:0] s_arlen, s_awlen;
  bit [2:0] s_arsize, s_awsize;
  bit [1:0] s_arburst, s_awburst;
  bit [5:0] s_aruser, s_awuser;
  bit [127:0] s_wdata;
  bit [15:0] s_wstrb;
  bit s_wlast;
  bit prev_ar_wait, prev_aw_wait, prev_w_wait;
  bit [127:0] prev_ar_payload, prev_aw_payload;
  bit [144:0] prev_w_payload;
  longint w_shown;  // cycle the current W beat went valid
  longint s_wshown;
  longint ar_shown, aw_shown;
  longint s_arshown, s_awshown;

  function new(virtual msl_tb_if vif, msl_tb_rng rng);
    this.vif = vif;
    this.rng = rng;
    reset();
  endfunction

  // BACKDOOR ACCESS
  function bit [7:0] peek(bit [63:0] addr);
    if (mem.exists(addr)) return mem[addr];
    // Unwritten memory reads as a fixed pattern of its address.
    return addr[7:0] ^ addr[15:8] ^ 8'hA5;
  endfunction

  function void poke(bit [63:0] addr, bit [7:0] value);
    mem[addr] = value;
  endfunction

  function void fill(bit [63:0] addr, int bytes, bit [7:0] value);
    for (int i = 0; i < bytes; i++) mem[addr+64'(i)] = value;
  endfunction

  function bit [127:0] peek_beat(bit [63:0] addr);
    bit [127:0] value;
    for (int i = 0; i < 16; i++) value[8*i+:8] = peek(addr + 64'(i));
    return value;
  endfunction

  // big-endian number of up to 256 bits
  function void poke_be(bit [63:0] addr, bit [255:0] value, int bytes);
    for (int i = 0; i < bytes; i++) mem[addr+64'(i)] = value[8*(bytes-1-i)+:8];
  endfunction

  function bit [255:0] peek_be(bit [63:0] addr, int bytes);
    bit [255:0] value = '0;
    for (int i = 0; i < bytes; i++) value[8*(bytes-1-i)+:8] = peek(addr + 64'(i));
    return value;
  endfunction

  function void add_error(bit [63:0] lo, bit [63:0] hi, bit [1:0] resp, bit on_read, bit on_write,
                          int uses);
    msl_tb_err_rule rule = new();
    rule.lo = lo;
    rule.hi = hi;
    rule.resp = resp;
    rule.on_read = on_read;
    rule.on_write = on_write;
    rule.uses = uses;
    rules.push_back(rule);
  endfunction

  function void clear_errors();
    rules.delete();
  endfunction

  function void add_slow(bit [63:0] lo, bit [63:0] hi, int extra);
    msl_tb_err_rule rule = new();
    rule.lo   = lo;
    rule.hi   = hi;
    rule.uses = extra;
    slow_rules.push_back(rule);
  endfunction

  function int slow_extra(bit [63:0] addr);
    foreach (slow_rules[i])
    if (addr >= slow_rules[i].lo && addr < slow_rules[i].hi) return slow_rules[i].uses;
    return 0;
  endfunction

  function void add_slow_write(bit [63:0] lo, bit [63:0] hi, int extra);
    msl_tb_err_rule rule = new();
    rule.lo   = lo;
    rule.hi   = hi;
    rule.uses = extra;
    slow_wr_rules.push_back(rule);
  endfunction

  function int slow_write_extra(bit [63:0] addr);
    foreach (slow_wr_rules[i])
    if (addr >= slow_wr_rules[i].lo && addr < slow_wr_rules[i].hi) return slow_wr_rules[i].uses;
    return 0;
  endfunction

  // read bursts accepted and not yet answered in full, of one address range
  function int reads_open(bit [63:0] lo, bit [63:0] hi);
    int count = 0;
    for (int i = 0; i < 16; i++)
    foreach (rd_q[i][k])
    if (rd_q[i][k].addr < hi && rd_q[i][k].addr + 64'((rd_q[i][k].len + 1) * 16) > lo) count++;
    return count;
  endfunction

  // write bursts accepted and not yet answered, of one address range
  function int writes_open(bit [63:0] lo, bit [63:0] hi);
    int count = 0;
    foreach (wr_outstanding[i])
    if (wr_outstanding[i].addr < hi && wr_outstanding[i].addr + 64'((wr_outstanding[i].len + 1) * 16) > lo)
      count++;
    return count;
  endfunction

  function void set_backpressure(int unsigned ready_pct, int unsigned gap_pct);
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    r_gap_pct = gap_pct;
    b_gap_pct = gap_pct;
  endfunction

  function void reset();
    for (int i = 0; i < 16; i++) begin
      rd_q[i].delete();
      b_q[i].delete();
    end
    w_wait.delete();
    w_orphan_data.delete();
    w_orphan_strb.delete();
    w_orphan_last.delete();
    w_orphan_shown.delete();
    wr_outstanding.delete();
    outstanding_rd = 0;
    outstanding_wr = 0;
    r_cur = null;
    b_cur = null;
    r_valid = 0;
    b_valid = 0;
    ar_fire = 0;
    aw_fire = 0;
    w_fire = 0;
    r_fire = 0;
    b_fire = 0;
    prev_ar_wait = 0;
    prev_aw_wait = 0;
    prev_w_wait = 0;
  endfunction

  function bit [1:0] match_error(bit [63:0] addr, int len, bit is_write);
    bit [63:0] last = addr + 64'((len + 1) * 16);
    foreach (rules[i]) begin
      if ((is_write ? rules[i].on_write : rules[i].on_read) && rules[i].uses != 0 &&
          addr < rules[i].hi && last > rules[i].lo) begin
        if (rules[i].uses > 0) rules[i].uses--;
        return rules[i].resp;
      end
    end
    return 2'b00;
  endfunction

  function void check_request(msl_tb_burst b);
    int owner = owner_of(b.addr);
    if (b.len > 15)
      msl_tb_report::error($sformatf("AXI burst longer than 16 beats: %s", b.describe()));
    if (b.size != 3'd4)
      msl_tb_report::error($sformatf("AXI size %0d is not 16 bytes: %s", b.size, b.describe()));
    if (b.burst != 2'b01)
      msl_tb_report::error($sformatf("AXI burst type %0d is not INCR: %s", b.burst, b.describe()));
    if (b.addr[3:0] != 0)
      msl_tb_report::error($sformatf("AXI burst not 16-byte aligned: %s", b.describe()));
    if (64'(b.addr[11:0]) + 64'((b.len + 1) * 16) > 64'd4096)
      msl_tb_report::error($sformatf("AXI burst crosses 4 KiB: %s", b.describe()));
    if (check_owner && owner != b.user)
      msl_tb_report::error(
          $sformatf(
          "AxUSER %0d differs from the owner %0d of the address: %s", b.user, owner, b.describe()));
  endfunction

  // TRANSFERS AT THE EDGE JUST PAST
  function void take_handshakes(longint cycle);
    if (ar_fire) begin
      msl_tb_burst b = new();
      b.is_write = 0;
      b.seq = seq++;
      b.accept_cycle = cycle;
      b.id = s_arid;
      b.addr = s_araddr;
      b.len = int'(s_arlen);
      b.size = s_arsize;
      b.burst = s_arburst;
      b.user = int'(s_aruser);
      b.shown_cycle = s_arshown;
      b.ready_cycle = cycle + longint'(rng.range(rd_lat_min, rd_lat_max)) +
          longint'(slow_extra(s_araddr));
      if (bound > 0) b.ready_cycle = b.shown_cycle + longint'(bound);
      b.resp = match_error(b.addr, b.len, 0);
      check_request(b);
      rd_q[b.id].push_back(b);
      if (bound > 0) bound_reads();
      outstanding_rd++;
      if (outstanding_rd > max_rd_seen) max_rd_seen = outstanding_rd;
      if (outstanding_rd > 16)
        msl_tb_report::error($sformatf("more than 16 read bursts outstanding: %0d", outstanding_rd
                             ));
      ar_events.push_back(b);
      if (logging) log.push_back(b);
      if (trace) msl_tb_report::info($sformatf("%s resp %0d", b.describe(), b.resp));
    end

    if (r_fire) begin
      r_cur.beat++;
      r_valid = 0;
      if (r_cur.beat > r_cur.len) begin
        r_cur.done_cycle = cycle;
        void'(rd_q[r_cur.id].pop_front());
        outstanding_rd--;
        r_cur = null;
      end
    end

    if (aw_fire) begin
      msl_tb_burst b = new();
      b.is_write = 1;
      b.seq = seq++;
      b.accept_cycle = cycle;
      b.id = s_awid;
      b.addr = s_awaddr;
      b.len = int'(s_awlen);
      b.size = s_awsize;
      b.burst = s_awburst;
      b.user = int'(s_awuser);
      b.shown_cycle = s_awshown;
      b.resp = match_error(b.addr, b.len, 1);
      check_request(b);
      w_wait.push_back(b);
      wr_outstanding.push_back(b);
      outstanding_wr++;
      if (outstanding_wr > max_wr_seen) max_wr_seen = outstanding_wr;
      if (outstanding_wr > 8)
        msl_tb_report::error($sformatf("more than 8 write bursts outstanding: %0d", outstanding_wr
                             ));
      aw_events.push_back(b);
      if (logging) log.push_back(b);
      if (trace) msl_tb_report::info($sformatf("%s resp %0d", b.describe(), b.resp));
      while (w_orphan_data.size() > 0 && b.data.size() <= b.len) begin
        b.data.push_back(w_orphan_data.pop_front());
        b.strb.push_back(w_orphan_strb.pop_front());
        b.shown.push_back(w_orphan_shown.pop_front());
        check_last(b, w_orphan_last.pop_front());
      end
    end

    if (w_fire) begin
      msl_tb_burst wb = new();
      msl_tb_burst target = null;
      wb.data.push_back(s_wdata);
      wb.strb.push_back(s_wstrb);
      wbeat_events.push_back(wb);
      foreach (w_wait[i]) begin
        if (target == null && w_wait[i].data.size() <= w_wait[i].len) target = w_wait[i];
      end
      if (target != null && w_orphan_data.size() == 0) begin
        target.data.push_back(s_wdata);
        target.strb.push_back(s_wstrb);
        target.shown.push_back(s_wshown);
        check_last(target, s_wlast);
      end else begin
        w_orphan_data.push_back(s_wdata);
        w_orphan_strb.push_back(s_wstrb);
        w_orphan_shown.push_back(s_wshown);
        w_orphan_last.push_back(s_wlast);
      end
    end

    // bursts with all their data wait for their response
    while (w_wait.size() > 0 && w_wait[0].data.size() == w_wait[0].len + 1) begin
      msl_tb_burst b = w_wait.pop_front();
      b.data_cycle = cycle;
      b.ready_cycle = cycle + longint'(rng.range(wr_lat_min, wr_lat_max)) +
          longint'(slow_write_extra(b.addr));
      if (bound > 0) b.ready_cycle = bound_write_ready(b);
      b_q[b.id].push_back(b);
    end

    if (b_fire) begin
      b_valid = 0;
      b_cur.done_cycle = cycle;
      if (b_cur.resp == 2'b00) apply(b_cur);
      void'(b_q[b_cur.id].pop_front());
      foreach (wr_outstanding[i]) begin
        if (wr_outstanding[i] == b_cur) begin
          wr_outstanding.delete(i);
          break;
        end
      end
      outstanding_wr--;
      applied.push_back(b_cur);
      b_cur = null;
    end
  endfunction

  // BURSTS AT THE BOUND
  // Read data returns in request order, so each new read moves the start of
  // the older ones earlier where its own beats would otherwise come too late.
  // The reads are planned newest first, each ending by its own bound and
  // before the next one starts, with two cycles a beat because the block need
  // not take a beat in every cycle. Valid is raised in the cycle after
  // ready_cycle and the handshake is seen one cycle later, hence the 2.
  function void bound_reads();
    msl_tb_burst open[$];
    longint next_start = 0;
    for (int i = 0; i < 16; i++) foreach (rd_q[i][k]) open.push_back(rd_q[i][k]);
    for (int i = 1; i < open.size(); i++)
    for (int k = i; k > 0 && open[k].seq < open[k-1].seq; k--) begin
      msl_tb_burst swap = open[k];
      open[k]   = open[k-1];
      open[k-1] = swap;
    end
    for (int k = open.size() - 1; k >= 0; k--) begin
      longint finish = open[k].shown_cycle + longint'(bound) - 2;
      longint start;
      if (k < open.size() - 1 && finish > next_start) finish = next_start;
      start = finish - 2 * longint'(open[k].len + 1 - open[k].beat);
      if (start < open[k].ready_cycle) open[k].ready_cycle = start;
      next_start = start;
    end
  endfunction

  function longint bound_write_ready(msl_tb_burst b);
    longint by_request = b.shown_cycle + longint'(bound);
    longint by_data = b.data_cycle + longint'(bound) - longint'(b.len + 1);
    return ((by_data > by_request) ? by_data : by_request) - 2;
  endfunction

  function void check_last(msl_tb_burst b, bit last);
    bit expect_last = (b.data.size() == b.len + 1);
    if (last != expect_last)
      msl_tb_report::error($sformatf(
                           "WLAST %0d on beat %0d of %s", last, b.data.size() - 1, b.describe()));
  endfunction

  function void apply(msl_tb_burst b);
    for (int k = 0; k <= b.len; k++) begin
      for (int j = 0; j < 16; j++) begin
        if (b.strb[k][j]) mem[b.addr+64'(16*k+j)] = b.data[k][8*j+:8];
      end
    end
  endfunction

  function msl_tb_burst pick(bit is_write, longint cycle);
    msl_tb_burst best = null;
    msl_tb_burst heads[$];
    for (int i = 0; i < 16; i++) begin
      if (is_write) begin
        if (b_q[i].size() > 0 && b_q[i][0].ready_cycle <= cycle) heads.push_back(b_q[i][0]);
      end else begin
        if (rd_q[i].size() > 0 && rd_q[i][0].ready_cycle <= cycle) heads.push_back(rd_q[i][0]);
      end
    end
    if (heads.size() == 0) return null;
    if (reorder) return heads[rng.range(0, heads.size()-1)];
    foreach (heads[i]) begin
      if (best == null || heads[i].seq < best.seq) best = heads[i];
    end
    return best;
  endfunction

  // OUTPUTS FOR THE NEXT EDGE
  function void drive(longint cycle, bit in_reset);
    if (in_reset) begin
      reset();
      vif.m_axi_awready = 0;
      vif.m_axi_wready = 0;
      vif.m_axi_arready = 0;
      vif.m_axi_rvalid = 0;
      vif.m_axi_bvalid = 0;
      vif.m_axi_rid = 0;
      vif.m_axi_rdata = 0;
      vif.m_axi_rresp = 0;
      vif.m_axi_rlast = 0;
      vif.m_axi_bid = 0;
      vif.m_axi_bresp = 0;
      return;
    end

    take_handshakes(cycle);

    if (!r_valid) begin
      if (r_cur == null) r_cur = pick(0, cycle);
      if (r_cur != null && !rng.chance(r_gap_pct)) r_valid = 1;
    end
    vif.m_axi_rvalid = r_valid;
    if (r_valid) begin
      vif.m_axi_rid   = r_cur.id;
      vif.m_axi_rdata = peek_beat(r_cur.addr + 64'(16 * r_cur.beat));
      vif.m_axi_rresp = r_cur.resp;
      vif.m_axi_rlast = (r_cur.beat == r_cur.len);
    end else begin
      vif.m_axi_rid   = 0;
      vif.m_axi_rlast = 0;
      vif.m_axi_rresp = 0;
    end

    if (!b_valid) begin
      b_cur = pick(1, cycle);
      if (b_cur != null && !rng.chance(b_gap_pct)) b_valid = 1;
      else b_cur = null;
    end
    vif.m_axi_bvalid = b_valid;
    vif.m_axi_bid = b_valid ? b_cur.id : 4'd0;
    vif.m_axi_bresp = b_valid ? b_cur.resp : 2'd0;

    vif.m_axi_arready = rng.chance(ar_ready_pct);
    vif.m_axi_awready = rng.chance(aw_ready_pct);
    vif.m_axi_wready = rng.chance(w_ready_pct);
  endfunction

  // SAMPLE JUST BEFORE THE EDGE
  function void sample (bit in_reset);
    bit [127:0] ar_payload, aw_payload;
    bit [144:0] w_payload;
    if (in_reset) begin
      ar_fire = 0;
      aw_fire = 0;
      w_fire = 0;
      r_fire = 0;
      b_fire = 0;
      prev_ar_wait = 0;
      prev_aw_wait = 0;
      prev_w_wait = 0;
      return;
    end
    ar_payload = {
      vif.m_axi_aruser,
      vif.m_axi_arburst,
      vif.m_axi_arsize,
      vif.m_axi_arlen,
      vif.m_axi_arid,
      vif.m_axi_araddr
    };
    aw_payload = {
      vif.m_axi_awuser,
      vif.m_axi_awburst,
      vif.m_axi_awsize,
      vif.m_axi_awlen,
      vif.m_axi_awid,
      vif.m_axi_awaddr
    };
    w_payload = {vif.m_axi_wlast, vif.m_axi_wstrb, vif.m_axi_wdata};
    if (prev_ar_wait && (!vif.m_axi_arvalid || ar_payload != prev_ar_payload))
      msl_tb_report::error("AR valid or payload changed before its handshake");
    if (prev_aw_wait && (!vif.m_axi_awvalid || aw_payload != prev_aw_payload))
      msl_tb_report::error("AW valid or payload changed before its handshake");
    if (prev_w_wait && (!vif.m_axi_wvalid || w_payload != prev_w_payload))
      msl_tb_report::error("W valid or payload changed before its handshake");

    ar_fire = vif.m_axi_arvalid && vif.m_axi_arready;
    aw_fire = vif.m_axi_awvalid && vif.m_axi_awready;
    w_fire  = vif.m_axi_wvalid && vif.m_axi_wready;
    r_fire  = vif.m_axi_rvalid && vif.m_axi_rready;
    if (vif.m_axi_rvalid && !vif.m_axi_rready && r_cur != null) r_cur.stalled++;
    b_fire = vif.m_axi_bvalid && vif.m_axi_bready;
    if (vif.m_axi_arvalid && !prev_ar_wait) ar_shown = msl_tb_report::cycle;
    if (vif.m_axi_awvalid && !prev_aw_wait) aw_shown = msl_tb_report::cycle;
    prev_ar_wait = vif.m_axi_arvalid && !vif.m_axi_arready;
    prev_aw_wait = vif.m_axi_awvalid && !vif.m_axi_awready;
    if (vif.m_axi_wvalid && !prev_w_wait) w_shown = msl_tb_report::cycle;
    s_wshown = w_shown;
    s_arshown = ar_shown;
    s_awshown = aw_shown;
    prev_w_wait = vif.m_axi_wvalid && !vif.m_axi_wready;
    prev_ar_payload = ar_payload;
    prev_aw_payload = aw_payload;
    prev_w_payload = w_payload;

    s_arid = vif.m_axi_arid;
    s_araddr = vif.m_axi_araddr;
    s_arlen = vif.m_axi_arlen;
    s_arsize = vif.m_axi_arsize;
    s_arburst = vif.m_axi_arburst;
    s_aruser = vif.m_axi_aruser;
    s_awid = vif.m_axi_awid;
    s_awaddr = vif.m_axi_awaddr;
    s_awlen = vif.m_axi_awlen;
    s_awsize = vif.m_axi_awsize;
    s_awburst = vif.m_axi_awburst;
    s_awuser = vif.m_axi_awuser;
    s_wdata = vif.m_axi_wdata;
    s_wstrb = vif.m_axi_wstrb;
    s_wlast = vif.m_axi_wlast;
  endfunction
endclass
