// Memory model, client models and reference arithmetic for the msl_dma testbench
package dma_tb_pkg;
  import msl_pkg::*;

  localparam int NUM_IDS = 16;
  localparam int NUM_FUNCS = 64;
  localparam longint unsigned PAGE = 4096;

  // RANDOM NUMBERS
  // A plain xorshift keeps randomize() out of the cycle loop
  class rng_t;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int range(int low, int high);
      return low + int'(next() % longint'(high - low + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  // ERRORS OF ONE CASE
  class report_t;
    int    errors;
    string first;

    function void fail(string message);
      if (errors == 0) first = message;
      if (errors < 20) $display("ERROR %0t: %s", $time, message);
      errors++;
    endfunction
  endclass

  // REFERENCE SPLIT: 16-beat INCR bursts inside 4 KiB pages
  class burst_t;
    int                    id;
    longint unsigned       addr;
    int                    len;  // beats
    int                    user;
    int                    beat;
    longint                ready_at;
    logic            [1:0] resp;
    bit                    optional;
  endclass

  function automatic void split_request(input longint unsigned addr, input int bytes, input int id,
                                        input int user, ref burst_t bursts[$]);
    longint unsigned first_beat = addr & ~64'hF;
    longint unsigned last_beat = (addr + bytes - 1) & ~64'hF;
    int beats = int'((last_beat - first_beat) / 16) + 1;
    longint unsigned current = first_beat;
    while (beats > 0) begin
      burst_t b = new();
      int room = int'((PAGE - (current % PAGE)) / 16);
      int len = 16;
      if (beats < len) len = beats;
      if (room < len) len = room;
      b.id   = id;
      b.addr = current;
      b.len  = len;
      b.user = user;
      bursts.push_back(b);
      current += 64'(len * 16);
      beats -= len;
    end
  endfunction

  // AXI4 SLAVE MEMORY
  class mem_model;
    virtual dma_axi_if axi;
    rng_t rng;
    report_t rep;

    byte unsigned mem[longint unsigned];
    bit bad[longint unsigned];  // beat addresses that answer SLVERR or DECERR

    int ar_ready_pct = 70;
    int aw_ready_pct = 70;
    int w_ready_pct = 70;
    int r_valid_pct = 80;
    int b_valid_pct = 80;
    int min_latency = 2;
    int max_latency = 40;

    longint cycle;
    burst_t rq[$];
    burst_t awq[$];
    burst_t bq[$];
    burst_t ar_exp[NUM_IDS][$];
    burst_t aw_exp[NUM_IDS][$];
    logic [127:0] wq_data[$];
    logic [15:0] wq_strb[$];
    bit wq_last[$];
    longint wq_since[$];

    bit r_hold;
    burst_t r_cur;
    bit b_hold;
    burst_t b_cur;
    bit w_shown;
    longint w_since;

    int reads_open;
    int writes_open;
    int max_reads_open;
    int max_writes_open;
    int reads_open_id[NUM_IDS];
    int writes_open_user[NUM_FUNCS];
    int reads_open_user[NUM_FUNCS];

    int qm_b_resps[4];  // B responses on the queue manager's ID, by BRESP

    bit kill_active;
    bit [NUM_FUNCS-1:0] kill_funcs;
    longint kill_cycle;
    int zeroed_beats;

    function new(virtual dma_axi_if axi, rng_t rng, report_t rep);
      this.axi = axi;
      this.rng = rng;
      this.rep = rep;
    endfunction

    function byte unsigned pattern(longint unsigned addr);
      return byte'(addr ^ (addr >> 8) ^ (addr >> 19) ^ 64'h5A);
    endfunction

    function byte unsigned read_byte(longint unsigned addr);
      return mem.exists(addr) ? mem[addr] : pattern(addr);
    endfunction

    function bit killed(int user);
      return kill_active && kill_funcs[user];
    endfunction

    function bit range_bad(longint unsigned first, longint unsigned last);
      for (longint unsigned beat = first & ~64'hF; beat <= last; beat += 16) begin
        if (bad.exists(beat)) return 1;
      end
      return 0;
    endfunction

    function logic [1:0] beat_resp(longint unsigned addr);
      if (!bad.exists(addr & ~64'hF)) return AXI_RESP_OKAY;
      return addr[4] ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
    endfunction

    function int latency();
      return rng.range(min_latency, max_latency);
    endfunction

    // Oldest burst of each ID that is due, one picked at random
    function int pick(ref burst_t list[$]);
      bit seen[NUM_IDS];
      int candidates[$];
      foreach (list[index]) begin
        if (!seen[list[index].id]) begin
          seen[list[index].id] = 1;
          if (list[index].ready_at <= cycle) candidates.push_back(index);
        end
      end
      if (candidates.size() == 0) return -1;
      return candidates[rng.range(0, candidates.size()-1)];
    endfunction

    function void drive();
      cycle++;
      axi.arready = rng.chance(ar_ready_pct);
      axi.awready = rng.chance(aw_ready_pct);
      axi.wready  = rng.chance(w_ready_pct);

      if (!r_hold && rng.chance(r_valid_pct)) begin
        int index = pick(rq);
        if (index >= 0) begin
          r_hold = 1;
          r_cur  = rq[index];
        end
      end
      axi.rvalid = r_hold;
      if (r_hold) begin
        longint unsigned beat_addr = r_cur.addr + 64'(16 * r_cur.beat);
        axi.rid   = 4'(r_cur.id);
        axi.rresp = beat_resp(beat_addr);
        axi.rlast = (r_cur.beat == r_cur.len - 1);
        for (int lane = 0; lane < 16; lane++) begin
          axi.rdata[lane*8+:8] = (axi.rresp == AXI_RESP_OKAY) ? read_byte(beat_addr + 64'(lane)) :
              8'(rng.next());
        end
      end else begin
        axi.rid   = 'x;
        axi.rdata = 'x;
        axi.rresp = 'x;
        axi.rlast = 'x;
      end

      if (!b_hold && rng.chance(b_valid_pct)) begin
        int index = pick(bq);
        if (index >= 0) begin
          b_hold = 1;
          b_cur  = bq[index];
        end
      end
      axi.bvalid = b_hold;
      axi.bid = b_hold ? 4'(b_cur.id) : 'x;
      axi.bresp = b_hold ? b_cur.resp : 'x;
    endfunction

    function void check_shape(string channel, longint unsigned addr, int len, int size, int burst);
      if (len > 15) rep.fail($sformatf("%s burst of %0d beats", channel, len + 1));
      if (addr[3:0] != 0) rep.fail($sformatf("%s address %h not 16-byte aligned", channel, addr));
      if ((addr % PAGE) + 64'(16 * (len + 1)) > PAGE) begin
        rep.fail($sformatf("%s burst at %h of %0d beats crosses 4 KiB", channel, addr, len + 1));
      end
      if (size != 4) rep.fail($sformatf("%s size %0d", channel, size));
      if (burst != 1) rep.fail($sformatf("%s burst type %0d", channel, burst));
    endfunction

    // The next burst of an ID must be the reference split of its requests, in order
    function void match_expected(string channel, ref burst_t expected[$], burst_t got);
      while (expected.size() > 0 && expected[0].optional &&
             !(expected[0].addr == got.addr && expected[0].len == got.len &&
               expected[0].user == got.user)) begin
        void'(expected.pop_front());
      end
      if (expected.size() == 0) begin
        rep.fail($sformatf("%s ID %0d: unexpected burst at %h", channel, got.id, got.addr));
        return;
      end
      if (expected[0].addr != got.addr || expected[0].len != got.len ||
          expected[0].user != got.user) begin
        rep.fail($sformatf(
                 "%s ID %0d: burst %h/%0d/user %0d, expected %h/%0d/user %0d",
                 channel,
                 got.id,
                 got.addr,
                 got.len,
                 got.user,
                 expected[0].addr,
                 expected[0].len,
                 expected[0].user
                 ));
      end
      void'(expected.pop_front());
    endfunction

    function void sample ();
      if (axi.arvalid && axi.arready) begin
        burst_t b = new();
        b.id = int'(axi.arid);
        b.addr = axi.araddr;
        b.len = int'(axi.arlen) + 1;
        b.user = int'(axi.aruser);
        b.ready_at = cycle + latency();
        check_shape("AR", axi.araddr, int'(axi.arlen), int'(axi.arsize), int'(axi.arburst));
        match_expected("AR", ar_exp[b.id], b);
        rq.push_back(b);
        reads_open++;
        reads_open_id[b.id]++;
        reads_open_user[b.user]++;
        if (reads_open > max_reads_open) max_reads_open = reads_open;
      end

      if (axi.rvalid && axi.rready) begin
        r_cur.beat++;
        if (r_cur.beat == r_cur.len) begin
          foreach (rq[index]) begin
            if (rq[index] == r_cur) begin
              rq.delete(index);
              break;
            end
          end
          reads_open--;
          reads_open_id[r_cur.id]--;
          reads_open_user[r_cur.user]--;
        end
        r_hold = 0;
      end

      if (axi.awvalid && axi.awready) begin
        burst_t b = new();
        b.id   = int'(axi.awid);
        b.addr = axi.awaddr;
        b.len  = int'(axi.awlen) + 1;
        b.user = int'(axi.awuser);
        check_shape("AW", axi.awaddr, int'(axi.awlen), int'(axi.awsize), int'(axi.awburst));
        match_expected("AW", aw_exp[b.id], b);
        awq.push_back(b);
        writes_open++;
        writes_open_user[b.user]++;
        if (writes_open > max_writes_open) max_writes_open = writes_open;
      end

      if (axi.wvalid && !w_shown) begin
        w_shown = 1;
        w_since = cycle;
      end
      if (axi.wvalid && axi.wready) begin
        wq_data.push_back(axi.wdata);
        wq_strb.push_back(axi.wstrb);
        wq_last.push_back(axi.wlast);
        wq_since.push_back(w_since);
        w_shown = 0;
      end

      while (awq.size() > 0 && wq_data.size() >= awq[0].len) begin
        burst_t b = awq.pop_front();
        bit error = range_bad(b.addr, b.addr + 64'(16 * b.len - 1));
        for (int beat = 0; beat < b.len; beat++) begin
          logic [127:0] data = wq_data.pop_front();
          logic [15:0] strb = wq_strb.pop_front();
          bit last = wq_last.pop_front();
          longint since = wq_since.pop_front();
          longint unsigned beat_addr = b.addr + 64'(16 * beat);
          if (last != (beat == b.len - 1)) begin
            rep.fail($sformatf("W beat %0d of burst at %h: WLAST %0d", beat, b.addr, last));
          end
          if (killed(b.user) && since > kill_cycle) begin
            if (strb != '0) begin
              rep.fail($sformatf(
                       "W beat at %h of reset function %0d has WSTRB %h", beat_addr, b.user, strb));
            end else begin
              zeroed_beats++;
            end
          end
          if (!error) begin
            for (int lane = 0; lane < 16; lane++) begin
              if (strb[lane]) mem[beat_addr+64'(lane)] = data[lane*8+:8];
            end
          end
        end
        b.resp = error ? (b.addr[4] ? AXI_RESP_DECERR : AXI_RESP_SLVERR) : AXI_RESP_OKAY;
        b.ready_at = cycle + latency();
        bq.push_back(b);
      end

      if (axi.bvalid && axi.bready) begin
        if (b_cur.id == int'(AXI_ID_QM)) qm_b_resps[b_cur.resp]++;
        foreach (bq[index]) begin
          if (bq[index] == b_cur) begin
            bq.delete(index);
            break;
          end
        end
        writes_open--;
        writes_open_user[b_cur.user]--;
        b_hold = 0;
      end
    endfunction

    function void mark_optional(bit [NUM_FUNCS-1:0] funcs);
      for (int id = 0; id < NUM_IDS; id++) begin
        foreach (ar_exp[id][index]) if (funcs[ar_exp[id][index].user]) ar_exp[id][index].optional = 1;
        foreach (aw_exp[id][index]) if (funcs[aw_exp[id][index].user]) aw_exp[id][index].optional = 1;
      end
    endfunction

    function bit idle();
      return rq.size() == 0 && awq.size() == 0 && bq.size() == 0 && wq_data.size() == 0 &&
          !axi.arvalid && !axi.awvalid && !axi.wvalid;
    endfunction

    function void check_end();
      for (int id = 0; id < NUM_IDS; id++) begin
        foreach (ar_exp[id][index]) begin
          if (!ar_exp[id][index].optional) begin
            rep.fail($sformatf("AR burst at %h never issued", ar_exp[id][index].addr));
          end
        end
        foreach (aw_exp[id][index]) begin
          if (!aw_exp[id][index].optional) begin
            rep.fail($sformatf("AW burst at %h never issued", aw_exp[id][index].addr));
          end
        end
      end
      if (wq_data.size() != 0) rep.fail($sformatf("%0d W beats without AW", wq_data.size()));
    endfunction
  endclass

  // REQUESTS
  class request_t;
    longint unsigned        addr;
    int                     bytes;
    int                     func;
    int                     id;
    bit                     raw;
    logic            [63:0] words                          [$];
    bit                     errs                           [$];
    int                     done;
    bit                     voided;
    bit                     expect_err;
    byte unsigned           expect_bytes[longint unsigned];
    byte unsigned           prior[longint unsigned];

    function int word_count();
      return (bytes + 7) / 8;
    endfunction

    // Address of byte i (0 = least significant) of delivered word k
    function longint unsigned byte_addr(int k, int i);
      if (raw) return addr + 64'(8 * k + i);
      return addr + 64'(bytes) - 1 - 64'(8 * (word_count() - 1 - k) + i);
    endfunction

    function bit in_field(longint unsigned a);
      return a >= addr && a < addr + 64'(bytes);
    endfunction

    function longint unsigned first_beat();
      return addr & ~64'hF;
    endfunction

    function longint unsigned last_beat();
      return (addr + 64'(bytes) - 1) & ~64'hF;
    endfunction
  endclass

  // READ CLIENT
  class rd_client;
    virtual msl_dma_rd_if vif;
    mem_model mem;
    rng_t rng;
    report_t rep;
    string name;

    request_t pending[$];
    request_t open[NUM_IDS][$];
    bit presenting;
    bit withdrawn;  // a withdrawn request leaves valid low for a cycle
    request_t cur;
    int ready_pct = 70;
    int present_pct = 60;
    bit void_now;
    int void_id;
    bit [NUM_IDS-1:0] held_ids;  // voided IDs not reused until id_busy falls
    int words_done;
    int requests_done;
    int voided_requests;

    function new(string name, virtual msl_dma_rd_if vif, mem_model mem, rng_t rng, report_t rep);
      this.name = name;
      this.vif  = vif;
      this.mem  = mem;
      this.rng  = rng;
      this.rep  = rep;
    endfunction

    function void expect_words(request_t r);
      longint unsigned fetched_low = r.first_beat();
      longint unsigned fetched_high = r.last_beat() + 15;
      r.words.delete();
      r.errs.delete();
      for (int k = 0; k < r.word_count(); k++) begin
        logic [63:0] word = '0;
        bit err = 0;
        for (int i = 0; i < 8; i++) begin
          longint unsigned a = r.byte_addr(k, i);
          if (r.in_field(a)) word[i*8+:8] = mem.read_byte(a);
          if (a >= fetched_low && a <= fetched_high && mem.bad.exists(a & ~64'hF)) err = 1;
        end
        r.words.push_back(word);
        r.errs.push_back(err);
      end
    endfunction

    function bit open_live(int id);
      foreach (open[id][index]) if (!open[id][index].voided) return 1;
      return 0;
    endfunction

    function void drive();
      if (!presenting && !withdrawn && pending.size() > 0 && rng.chance(
              present_pct
          ) && !held_ids[pending[0].id]) begin
        cur = pending.pop_front();
        presenting = 1;
      end
      withdrawn = 0;
      vif.req_valid = presenting;
      vif.req_addr = presenting ? cur.addr : 'x;
      vif.req_bytes = presenting ? 10'(cur.bytes) : 'x;
      vif.req_func = presenting ? 6'(cur.func) : 'x;
      vif.req_id = presenting ? 4'(cur.id) : 'x;
      vif.req_raw = presenting ? cur.raw : 'x;
      vif.data_ready = rng.chance(ready_pct);
      vif.void_valid = void_now;
      vif.void_id = void_now ? 4'(void_id) : 'x;
    endfunction

    function void sample (bit kill_rise, bit kill_active, bit [NUM_FUNCS-1:0] kill_funcs);
      // busy must cover every live request and every burst still returning
      for (int id = 0; id < NUM_IDS; id++) begin
        if ((open_live(id) || mem.reads_open_id[id] > 0) && !vif.id_busy[id]) begin
          rep.fail($sformatf("%s: id_busy[%0d] low with reads outstanding", name, id));
        end
        if (held_ids[id] && !vif.id_busy[id] && !void_now) held_ids[id] = 0;
      end

      if (vif.data_valid && vif.data_ready) begin
        int id = int'(vif.data_id);
        while (open[id].size() > 0 && open[id][0].voided) begin
          void'(open[id].pop_front());
          voided_requests++;
        end
        if (open[id].size() == 0) begin
          rep.fail($sformatf("%s: word on ID %0d with no live request", name, id));
        end else begin
          request_t r = open[id][0];
          int k = r.done;
          if (!r.errs[k] && vif.data !== r.words[k]) begin
            rep.fail($sformatf(
                     "%s: ID %0d request at %h (%0d bytes, raw %0d) word %0d: %h, expected %h",
                     name,
                     id,
                     r.addr,
                     r.bytes,
                     r.raw,
                     k,
                     vif.data,
                     r.words[k]
                     ));
          end
          if (vif.data_err !== r.errs[k]) begin
            rep.fail($sformatf(
                     "%s: ID %0d request at %h word %0d: data_err %0d, expected %0d",
                     name,
                     id,
                     r.addr,
                     k,
                     vif.data_err,
                     r.errs[k]
                     ));
          end
          if (vif.data_last !== (k == r.word_count() - 1)) begin
            rep.fail($sformatf(
                     "%s: ID %0d request at %h word %0d: data_last %0d",
                     name,
                     id,
                     r.addr,
                     k,
                     vif.data_last
                     ));
          end
          r.done++;
          words_done++;
          if (r.done == r.word_count()) begin
            void'(open[id].pop_front());
            requests_done++;
          end
        end
      end

      if (void_now) begin
        foreach (open[void_id][index]) open[void_id][index].voided = 1;
        held_ids[void_id] = 1;
        void_now = 0;
      end

      if (kill_rise) begin
        for (int id = 0; id < NUM_IDS; id++) begin
          foreach (open[id][index]) begin
            if (kill_funcs[open[id][index].func]) open[id][index].voided = 1;
          end
        end
        for (int index = pending.size() - 1; index >= 0; index--) begin
          if (kill_funcs[pending[index].func]) pending.delete(index);
        end
      end

      if (vif.req_valid && vif.req_ready) begin
        presenting = 0;
        if (!(kill_active && kill_funcs[cur.func])) begin
          burst_t bursts[$];
          expect_words(cur);
          open[cur.id].push_back(cur);
          split_request(cur.addr, cur.bytes, cur.id, cur.func, bursts);
          foreach (bursts[index]) mem.ar_exp[cur.id].push_back(bursts[index]);
        end
      end else if (presenting && kill_active && kill_funcs[cur.func]) begin
        presenting = 0;
        withdrawn  = 1;
      end
    endfunction

    function bit idle();
      if (presenting || pending.size() > 0) return 0;
      for (int id = 0; id < NUM_IDS; id++) if (open_live(id)) return 0;
      return 1;
    endfunction
  endclass

  // WRITE CLIENT
  class wr_client;
    virtual msl_dma_wr_if vif;
    mem_model mem;
    rng_t rng;
    report_t rep;
    string name;

    request_t pending[$];
    request_t open[NUM_IDS][$];
    request_t sending[$];
    bit presenting;
    bit withdrawn;  // a withdrawn request leaves valid low for a cycle
    request_t cur;
    bit word_shown;
    int ready_pct = 70;
    int present_pct = 60;
    int data_pct = 75;
    int requests_done;
    int errors_seen;
    // The queue manager's port: a reset function's requests are answered too
    bit answers_voided;
    int voided_answers;

    function new(string name, virtual msl_dma_wr_if vif, mem_model mem, rng_t rng, report_t rep);
      this.name = name;
      this.vif  = vif;
      this.mem  = mem;
      this.rng  = rng;
      this.rep  = rep;
    endfunction

    // Words carry random bytes outside the field, which must never reach memory
    function void make_words(request_t r);
      r.words.delete();
      r.expect_bytes.delete();
      for (int k = 0; k < r.word_count(); k++) begin
        logic [63:0] word;
        word = {rng.next()};
        for (int i = 0; i < 8; i++) begin
          longint unsigned a = r.byte_addr(k, i);
          if (r.in_field(a)) r.expect_bytes[a] = word[i*8+:8];
        end
        r.words.push_back(word);
      end
    endfunction

    function void drive();
      if (!presenting && !withdrawn && pending.size() > 0 && rng.chance(present_pct)) begin
        cur = pending.pop_front();
        presenting = 1;
      end
      withdrawn = 0;
      vif.req_valid = presenting;
      vif.req_addr = presenting ? cur.addr : 'x;
      vif.req_bytes = presenting ? 10'(cur.bytes) : 'x;
      vif.req_func = presenting ? 6'(cur.func) : 'x;
      vif.req_id = presenting ? 4'(cur.id) : 'x;
      vif.req_raw = presenting ? cur.raw : 'x;
      if (!word_shown && sending.size() > 0 && rng.chance(data_pct)) word_shown = 1;
      vif.data_valid = word_shown;
      vif.data = word_shown ? sending[0].words[sending[0].done] : 'x;
      vif.rsp_ready = rng.chance(ready_pct);
    endfunction

    function void check_memory(request_t r);
      longint unsigned low = r.first_beat() - 16;
      longint unsigned high = r.last_beat() + 32;
      for (longint unsigned a = low; a < high; a++) begin
        byte unsigned got = mem.read_byte(a);
        byte unsigned want = r.in_field(a) ? r.expect_bytes[a] : r.prior[a];
        if (got != want) begin
          rep.fail($sformatf(
                   "%s: write at %h (%0d bytes, raw %0d): byte %h is %h, expected %h%s",
                   name,
                   r.addr,
                   r.bytes,
                   r.raw,
                   a,
                   got,
                   want,
                   r.in_field(
                       a
                   ) ? "" : " (outside the field)"
                   ));
          return;
        end
      end
    endfunction

    function void sample (bit kill_rise, bit kill_active, bit [NUM_FUNCS-1:0] kill_funcs);
      if (vif.data_valid && vif.data_ready) begin
        sending[0].done++;
        if (sending[0].done == sending[0].word_count()) void'(sending.pop_front());
        word_shown = 0;
      end

      if (vif.rsp_valid && vif.rsp_ready) begin
        int id = int'(vif.rsp_id);
        if (!answers_voided)
          while (open[id].size() > 0 && open[id][0].voided) void'(open[id].pop_front());
        if (open[id].size() == 0) begin
          rep.fail($sformatf("%s: response on ID %0d with no live request", name, id));
        end else if (open[id][0].voided) begin
          void'(open[id].pop_front());
          voided_answers++;
        end else begin
          request_t r = open[id].pop_front();
          if (vif.rsp_err !== r.expect_err) begin
            rep.fail($sformatf(
                     "%s: write at %h: rsp_err %0d, expected %0d",
                     name,
                     r.addr,
                     vif.rsp_err,
                     r.expect_err
                     ));
          end
          if (r.expect_err) errors_seen++;
          else check_memory(r);
          requests_done++;
        end
      end

      if (kill_rise) begin
        for (int id = 0; id < NUM_IDS; id++) begin
          foreach (open[id][index]) begin
            if (kill_funcs[open[id][index].func]) open[id][index].voided = 1;
          end
        end
        for (int index = pending.size() - 1; index >= 0; index--) begin
          if (kill_funcs[pending[index].func]) pending.delete(index);
        end
      end

      if (vif.req_valid && vif.req_ready) begin
        presenting = 0;
        // A result write taken during a reset of its function still goes out,
        // with zero strobes and no response
        if (answers_voided && kill_active && kill_funcs[cur.func])
          rep.fail($sformatf("%s: request at %h of a reset function accepted", name, cur.addr));
        begin
          burst_t bursts[$];
          make_words(cur);
          cur.expect_err = mem.range_bad(cur.first_beat(), cur.last_beat());
          for (longint unsigned a = cur.first_beat() - 16; a < cur.last_beat() + 32; a++) begin
            cur.prior[a] = mem.read_byte(a);
          end
          cur.voided = kill_active && kill_funcs[cur.func];
          open[cur.id].push_back(cur);
          sending.push_back(cur);
          split_request(cur.addr, cur.bytes, cur.id, cur.func, bursts);
          foreach (bursts[index]) mem.aw_exp[cur.id].push_back(bursts[index]);
        end
      end else if (presenting && kill_active && kill_funcs[cur.func]) begin
        presenting = 0;
        withdrawn  = 1;
      end
    endfunction

    function bit idle();
      if (presenting || pending.size() > 0 || sending.size() > 0) return 0;
      for (int id = 0; id < NUM_IDS; id++) begin
        foreach (open[id][index]) if (answers_voided || !open[id][index].voided) return 0;
      end
      return 1;
    endfunction
  endclass

endpackage
