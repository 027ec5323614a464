// AXI4-LITE REQUEST
class msl_tb_axil_req;
  bit            is_write;
  bit     [17:0] addr;
  bit     [31:0] data;
  bit     [ 3:0] strb                                           = 4'hF;
  bit     [31:0] rdata;
  bit     [ 1:0] resp;
  bit            done;
  bit            aborted;
  longint        start_cycle;
  longint        accept_cycle;  // AR, or the later of AW and W
  longint        resp_cycle;
  int            aw_delay;
  int            w_delay;
endclass

// AXI4-LITE MASTER
class msl_tb_axil;
  virtual msl_tb_if vif;
  msl_tb_rng rng;

  int unsigned b_ready_pct = 100;
  int unsigned r_ready_pct = 100;
  int unsigned valid_delay_max = 0;  // random delay of AW, W and AR valid
  int timeout = 4000;
  int timeouts;
  bit trace;

  msl_tb_axil_req pending[$];
  msl_tb_axil_req cur;
  bit aw_done, w_done, a_done;
  bit aw_fire, w_fire, ar_fire, b_fire, r_fire;
  bit [31:0] s_rdata;
  bit [1:0] s_resp;
  bit prev_b_wait, prev_r_wait;
  bit [31:0] prev_rdata;
  bit [1:0] prev_rresp, prev_bresp;
  bit ar_ready_seen;  // arready at the last sample

  // secret words that must never be read back
  bit [31:0] secret_words[$];

  function new(virtual msl_tb_if vif, msl_tb_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void push(msl_tb_axil_req req);
    pending.push_back(req);
  endfunction

  function void abort_all();
    if (cur != null) begin
      cur.aborted = 1;
      cur.done = 1;
    end
    foreach (pending[i]) begin
      pending[i].aborted = 1;
      pending[i].done = 1;
    end
    pending.delete();
    cur = null;
  endfunction

  function void drive(longint cycle, bit in_reset, bit may_start);
    if (in_reset) begin
      if (cur != null) begin
        cur.aborted = 1;
        cur.done = 1;
        cur = null;
      end
      aw_fire = 0;
      w_fire = 0;
      ar_fire = 0;
      b_fire = 0;
      r_fire = 0;
      vif.s_axil_awvalid = 0;
      vif.s_axil_wvalid = 0;
      vif.s_axil_arvalid = 0;
      vif.s_axil_bready = 0;
      vif.s_axil_rready = 0;
      vif.s_axil_awaddr = 0;
      vif.s_axil_araddr = 0;
      vif.s_axil_wdata = 0;
      vif.s_axil_wstrb = 0;
      vif.s_axil_awprot = 0;
      vif.s_axil_arprot = 0;
      return;
    end

    if (cur != null) begin
      if (aw_fire) aw_done = 1;
      if (w_fire) w_done = 1;
      if (ar_fire) a_done = 1;
      if ((aw_fire || w_fire) && aw_done && w_done) cur.accept_cycle = cycle;
      if (ar_fire) cur.accept_cycle = cycle;
      if (b_fire || r_fire) begin
        cur.resp = s_resp;
        cur.rdata = s_rdata;
        cur.resp_cycle = cycle;
        cur.done = 1;
        if (trace)
          msl_tb_report::info($sformatf(
                              "AXI-Lite %s %h data %h",
                              cur.is_write ? "write" : "read",
                              cur.addr,
                              cur.is_write ? cur.data : cur.rdata
                              ));
        if (s_resp != 2'b00)
          msl_tb_report::error($sformatf("AXI-Lite response %0d at address %h", s_resp, cur.addr));
        if (r_fire) check_secret(cur.rdata);
        cur = null;
      end else if (cycle - cur.start_cycle > timeout) begin
        msl_tb_report::error($sformatf(
                             "AXI-Lite %s at %h got no response in %0d cycles",
                             cur.is_write ? "write" : "read",
                             cur.addr,
                             timeout
                             ));
        timeouts++;
        cur.aborted = 1;
        cur.done = 1;
        cur = null;
      end
    end else if (b_fire || r_fire) begin
      msl_tb_report::error("AXI-Lite response with no request outstanding");
    end

    if (cur == null && pending.size() > 0 && may_start) begin
      cur = pending.pop_front();
      cur.start_cycle = cycle;
      cur.aw_delay = int'(rng.range(0, valid_delay_max));
      cur.w_delay = int'(rng.range(0, valid_delay_max));
      aw_done = 0;
      w_done = 0;
      a_done = 0;
    end

    vif.s_axil_awvalid = 0;
    vif.s_axil_wvalid  = 0;
    vif.s_axil_arvalid = 0;
    if (cur != null) begin
      if (cur.is_write) begin
        vif.s_axil_awvalid = !aw_done && cur.aw_delay == 0;
        vif.s_axil_wvalid  = !w_done && cur.w_delay == 0;
        if (cur.aw_delay > 0) cur.aw_delay--;
        if (cur.w_delay > 0) cur.w_delay--;
        vif.s_axil_awaddr = cur.addr;
        vif.s_axil_wdata  = cur.data;
        vif.s_axil_wstrb  = cur.strb;
        vif.s_axil_awprot = 3'(rng.range(0, 7));
      end else begin
        vif.s_axil_arvalid = !a_done && cur.aw_delay == 0;
        if (cur.aw_delay > 0) cur.aw_delay--;
        vif.s_axil_araddr = cur.addr;
        vif.s_axil_arprot = 3'(rng.range(0, 7));
      end
    end
    vif.s_axil_bready = rng.chance(b_ready_pct);
    vif.s_axil_rready = rng.chance(r_ready_pct);
  endfunction

  function void check_secret(bit [31:0] value);
    foreach (secret_words[i]) begin
      if (value == secret_words[i])
        msl_tb_report::error($sformatf("AXI-Lite read data %h equals a private key word", value));
    end
  endfunction

  function void sample (bit in_reset);
    if (in_reset) begin
      prev_b_wait = 0;
      prev_r_wait = 0;
      return;
    end
    if (prev_b_wait && (!vif.s_axil_bvalid || vif.s_axil_bresp != prev_bresp))
      msl_tb_report::error("AXI-Lite B valid or response changed before its handshake");
    if (prev_r_wait && (!vif.s_axil_rvalid || vif.s_axil_rdata != prev_rdata || vif.s_axil_rresp != prev_rresp))
      msl_tb_report::error("AXI-Lite R valid or data changed before its handshake");
    aw_fire = vif.s_axil_awvalid && vif.s_axil_awready;
    w_fire = vif.s_axil_wvalid && vif.s_axil_wready;
    ar_fire = vif.s_axil_arvalid && vif.s_axil_arready;
    b_fire = vif.s_axil_bvalid && vif.s_axil_bready;
    r_fire = vif.s_axil_rvalid && vif.s_axil_rready;
    ar_ready_seen = vif.s_axil_arready;
    s_resp = b_fire ? vif.s_axil_bresp : vif.s_axil_rresp;
    s_rdata = vif.s_axil_rdata;
    prev_b_wait = vif.s_axil_bvalid && !vif.s_axil_bready;
    prev_r_wait = vif.s_axil_rvalid && !vif.s_axil_rready;
    prev_bresp = vif.s_axil_bresp;
    prev_rdata = vif.s_axil_rdata;
    prev_rresp = vif.s_axil_rresp;
  endfunction
endclass

// INTERRUPT RECORD
class msl_tb_irq;
  int queue;
  int func;
  longint cycle;
endclass

// ENDPOINT: FUNCTION RESETS, ENABLES, INTERRUPT SINK
class msl_tb_endpoint;
  virtual msl_tb_if vif;
  msl_tb_rng rng;

  int unsigned irq_ready_pct = 100;
  bit [63:0] func_enable = '1;
  bit [63:0] flr_next;
  bit tamper;
  bit [63:0] release_flr;  // requests sent when rst_n rises
  int release_flr_delay;  // 0: with the rising rst_n, 1: one cycle later

  longint flr_req_cycle[64];
  bit [63:0] flr_pending;
  longint flr_done_cycle[64];
  int flr_latency[64];
  bit [63:0] prev_done;
  msl_tb_reset_sets sets;
  bit [63:0] enable_driven = '1;

  bit irq_fire;
  int s_irq_queue, s_irq_func;
  bit prev_irq_wait;
  bit [11:0] prev_irq_payload;
  msl_tb_irq irq_events[$];

  function new(virtual msl_tb_if vif, msl_tb_rng rng);
    this.vif = vif;
    this.rng = rng;
    sets = new();
    for (int f = 0; f < 64; f++) flr_done_cycle[f] = -1;
  endfunction

  function void request_flr(int f);
    flr_next[f] = 1;
    flr_pending[f] = 1;
    flr_req_cycle[f] = msl_tb_report::cycle + 1;
    flr_done_cycle[f] = -1;
  endfunction

  // Called in the cycle rst_n is driven high
  function void on_release(longint cycle);
    if (release_flr == 0) return;
    if (release_flr_delay == 0) begin
      vif.flr_req = release_flr;
      sets.arrive(cycle, release_flr, 0);
      for (int f = 0; f < 64; f++) begin
        if (release_flr[f]) begin
          flr_pending[f] = 1;
          flr_req_cycle[f] = cycle;
          flr_done_cycle[f] = -1;
        end
      end
    end else begin
      for (int f = 0; f < 64; f++) if (release_flr[f]) request_flr(f);
    end
    release_flr = 0;
  endfunction

  // A handshake sampled before reset was asserted is still taken here. In the
  // cycle rst_n is driven low irq_ready stays low, so no interrupt can be handed
  // over at the edge that starts the reset.
  function void drive(longint cycle, bit in_reset, bit reset_next = 0);
    if (in_reset) begin
      flr_pending = 0;
      flr_next = 0;
      irq_fire = 0;
      vif.flr_req = 0;
      vif.irq_ready = 0;
      vif.func_enable = func_enable;
      vif.tamper = tamper;
      enable_driven = func_enable;
      sets.clear();
      return;
    end
    if (irq_fire) begin
      msl_tb_irq irq = new();
      irq.queue = s_irq_queue;
      irq.func  = s_irq_func;
      irq.cycle = cycle;
      irq_events.push_back(irq);
    end
    vif.flr_req = flr_next;
    sets.arrive(cycle, flr_next, enable_driven & ~func_enable);
    enable_driven = func_enable;
    flr_next = 0;
    vif.func_enable = func_enable;
    vif.tamper = tamper;
    vif.irq_ready = !reset_next && rng.chance(irq_ready_pct);
  endfunction

  function void sample (longint cycle, bit in_reset);
    bit [11:0] payload;
    if (in_reset) begin
      irq_fire = 0;
      prev_irq_wait = 0;
      prev_done = 0;
      return;
    end
    for (int f = 0; f < 64; f++) begin
      if (vif.flr_done[f]) begin
        if (prev_done[f]) begin
          msl_tb_report::error($sformatf("flr_done[%0d] longer than one cycle", f));
        end else begin
          string  problem;
          longint from = sets.done(f, cycle, problem);
          if (problem != "") msl_tb_report::error($sformatf("flr_done[%0d] %s", f, problem));
          if (from >= 0) begin
            flr_done_cycle[f] = cycle;
            flr_latency[f] = int'(cycle - from);
            msl_tb_report::info($sformatf(
                                "flr_done[%0d] %0d cycles after the request", f, flr_latency[f]));
            if (flr_latency[f] > 2000)
              msl_tb_report::error($sformatf("flr_done[%0d] took %0d cycles", f, flr_latency[f]));
          end
          flr_pending[f] = sets.pending(f);
        end
      end
    end
    sets.tick(cycle);
    prev_done = vif.flr_done;
    payload   = {vif.irq_queue, vif.irq_func};
    if (prev_irq_wait && (!vif.irq_valid || payload != prev_irq_payload))
      msl_tb_report::error("irq valid or payload changed before its handshake");
    irq_fire = vif.irq_valid && vif.irq_ready;
    s_irq_queue = int'(vif.irq_queue);
    s_irq_func = int'(vif.irq_func);
    prev_irq_wait = vif.irq_valid && !vif.irq_ready;
    prev_irq_payload = payload;
  endfunction
endclass

// ENTROPY SOURCE
class msl_tb_entropy;
  virtual msl_tb_if vif;
  msl_tb_rng rng;

  int unsigned gap_pct = 0;
  bit [63:0] words[$];  // words to give before the filler
  bit [63:0] consumed[$];
  longint consumed_cycle[$];
  bit [63:0] filler_state = 64'h0123_4567_89AB_CDEF;
  bit valid;
  bit [63:0] data;
  bit fire;

  function new(virtual msl_tb_if vif, msl_tb_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function bit [63:0] filler();
    filler_state ^= filler_state << 13;
    filler_state ^= filler_state >> 7;
    filler_state ^= filler_state << 17;
    return filler_state;
  endfunction

  function void drive(longint cycle, bit in_reset);
    if (in_reset) begin
      valid = 0;
      fire = 0;
      vif.entropy_valid = 0;
      vif.entropy_data = 0;
      return;
    end
    if (fire) begin
      consumed.push_back(data);
      consumed_cycle.push_back(cycle);
      valid = 0;
    end
    if (!valid && !rng.chance(gap_pct)) begin
      valid = 1;
      data  = (words.size() > 0) ? words.pop_front() : filler();
    end
    vif.entropy_valid = valid;
    vif.entropy_data  = data;
  endfunction

  function void sample (bit in_reset);
    fire = !in_reset && vif.entropy_valid && vif.entropy_ready;
  endfunction
endclass
