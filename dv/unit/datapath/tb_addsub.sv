// Unit bench of msl_addsub on the real operand RAM, with modulus cache, digit and product models
module tb_addsub;
  import msl_pkg::*;

`ifdef TB_WORD_BITS
  localparam int unsigned WORD_BITS = `TB_WORD_BITS;
`else
  localparam int unsigned WORD_BITS = 64;
`endif
  localparam int unsigned LANES = CTX_BANKS;
  localparam int unsigned SLICE_BITS = LANES * WORD_BITS;
  localparam int unsigned BIG_BITS = 4608;
  localparam int unsigned MOD_SLICES = 9;

  typedef logic [BIG_BITS-1:0] big_t;
  typedef logic [LANES-1:0][WORD_BITS-1:0] slice_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic abort = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  msl_unit_if #(.cmd_t(as_cmd_t)) as_cmd ();
  msl_ram_port_if #(.WORD_BITS(WORD_BITS)) mul_port ();
  msl_ram_port_if #(.WORD_BITS(WORD_BITS)) as_port ();
  msl_ram_port_if #(.WORD_BITS(WORD_BITS)) sc_port ();
  msl_fwd_if #(.WORD_BITS(WORD_BITS)) fwd ();
  msl_modc_if #(.WORD_BITS(WORD_BITS)) modc ();
  msl_digit_if digit ();
  logic idle;
  logic [NUM_CTX-1:0] zeroize_done;
  slice_t st_rd_data;

  msl_opram #(
      .WORD_BITS(WORD_BITS)
  ) u_opram (
      .clk         (clk),
      .rst_n       (rst_n),
      .engine_ctx  (1'b0),
      .mul_port    (mul_port.ram),
      .as_port     (as_port.ram),
      .sc_port     (sc_port.ram),
      .st_wr_valid (1'b0),
      .st_wr_ctx   (1'b1),
      .st_wr_addr  ('0),
      .st_wr_mask  ('0),
      .st_wr_data  ('0),
      .st_rd_valid (1'b0),
      .st_rd_ctx   (1'b1),
      .st_rd_addr  ('0),
      .st_rd_data  (st_rd_data),
      .zeroize     ('0),
      .zeroize_done(zeroize_done)
  );

  msl_addsub #(
      .WORD_BITS(WORD_BITS)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .abort(abort),
      .cmd  (as_cmd.unit),
      .ram  (as_port.client),
      .fwd  (fwd.addsub),
      .modc (modc.addsub),
      .digit(digit.addsub),
      .idle (idle)
  );

  assign sc_port.rd_req  = 1'b0;
  assign sc_port.rd_addr = '0;
  assign sc_port.rd_mask = '0;
  assign sc_port.wr_req  = 1'b0;
  assign sc_port.wr_addr = '0;
  assign sc_port.wr_mask = '0;
  assign sc_port.wr_data = '0;

  // MODULUS CACHE MODEL
  slice_t modulus[2][MOD_SLICES];

  always @(posedge clk) begin
    if (modc.rd_valid) modc.rd_data <= modulus[modc.mod_sel][modc.slice];
  end

  // EVENT MONITOR
  int rel_count[32];
  int wb_count[32];
  longint unsigned accept_cycle[32];
  longint unsigned wb_cycle[32];
  longint unsigned step_cycle[32];
  logic step_seen[32];
  int flag_count;
  logic last_flag;
  int top_port_refusals;
  int read_refusals;
  int write_refusals;
  int bypass_reads;
  int late_bypass_reads;  // served by a slot drained in the cycle before

  always @(posedge clk) begin
    if (rst_n) begin
      if (as_cmd.valid && as_cmd.ready) accept_cycle[as_cmd.cmd.tag] = cycle;
      if (fwd.valid && fwd.ready && fwd.beat == 0) accept_cycle[fwd.cmd.tag] = cycle;
      if (u_dut.cmd_go && u_dut.step_done && !step_seen[u_dut.view.tag]) begin
        step_seen[u_dut.view.tag]  = 1'b1;
        step_cycle[u_dut.view.tag] = cycle;
      end
      if (as_cmd.rel_valid) rel_count[as_cmd.rel_tag]++;
      if (as_cmd.wb_valid) begin
        wb_count[as_cmd.wb_tag]++;
        wb_cycle[as_cmd.wb_tag] = cycle;
      end
      if (as_cmd.flag_valid) begin
        flag_count++;
        last_flag = as_cmd.flag;
      end
      if (u_dut.m1_valid && u_dut.m1_item.reads && u_dut.look_mask != '0) begin
        bypass_reads++;
        for (int i = 0; i < $size(u_dut.u_slots.slot_recent); i++) begin
          if (u_dut.u_slots.slot_recent[i] && !u_dut.u_slots.slot_full[i] &&
              u_dut.u_slots.slot_addr[i] == u_dut.m1_item.rd_addr &&
              u_dut.u_slots.slot_tag[i] != u_dut.m1_item.tag)
            late_bypass_reads++;
        end
      end
      if (as_port.rd_req && !as_port.rd_gnt) read_refusals++;
      if (as_port.wr_req && !as_port.wr_gnt) write_refusals++;
      if (mul_port.rd_req && !mul_port.rd_gnt) top_port_refusals++;
      if (mul_port.wr_req && !mul_port.wr_gnt) top_port_refusals++;
    end
  end

  // DRIVERS
  class Stimulus;
    as_cmd_t cmds[$];
    int cmd_after[$];  // tag whose write-back a command waits for, or -1
    int unsigned cmd_writes[$];
    digit_t digits[$];
    logic digit_bits[$];
    mul_cmd_t fwd_cmds[$];
    big_t fwd_values[$];
  endclass

  Stimulus stim = new();

  // Handshakes sampled at the clock edge, used by the drivers at the next falling edge
  logic cmd_taken_q;
  logic digit_taken_q;
  logic fwd_taken_q;
  always @(posedge clk) begin
    cmd_taken_q   <= as_cmd.valid && as_cmd.ready;
    digit_taken_q <= digit.valid && digit.ready;
    fwd_taken_q   <= fwd.valid && fwd.ready;
  end
  int pending_cmds;
  int pending_digits;
  int pending_fwd;

  initial begin
    as_cmd.valid = 1'b0;
    as_cmd.cmd   = '0;
    forever begin
      @(negedge clk);
      if (as_cmd.valid && cmd_taken_q) begin
        as_cmd.valid = 1'b0;
        pending_cmds--;
      end
      if (!as_cmd.valid && stim.cmds.size() > 0) begin
        // A dependent command goes out the cycle after its source is written,
        // as the sequencer's scoreboard would issue it
        if (stim.cmd_after[0] < 0 || wb_count[stim.cmd_after[0]] > 0) begin
          as_cmd.cmd = stim.cmds.pop_front();
          void'(stim.cmd_after.pop_front());
          as_cmd.valid = 1'b1;
        end
      end
    end
  end

  initial begin
    digit.valid = 1'b0;
    digit.digit = '0;
    digit.bit_value = 1'b0;
    forever begin
      @(negedge clk);
      if (digit.valid && digit_taken_q) begin
        digit.valid = 1'b0;
        pending_digits--;
      end
      if (!digit.valid && stim.digits.size() > 0) begin
        digit.digit = stim.digits.pop_front();
        digit.bit_value = stim.digit_bits.pop_front();
        digit.valid = 1'b1;
      end
    end
  end

  int   beat_index;
  int   beat_count;
  big_t beat_value;

  initial begin
    fwd.valid = 1'b0;
    fwd.cmd = '0;
    fwd.data = '0;
    fwd.beat = '0;
    fwd.last = 1'b0;
    beat_count = 0;
    forever begin
      @(negedge clk);
      if (fwd.valid && fwd_taken_q) begin
        beat_index++;
        if (beat_index == beat_count) begin
          fwd.valid = 1'b0;
          pending_fwd--;
          beat_count = 0;
        end
      end
      if (beat_count == 0 && stim.fwd_cmds.size() > 0) begin
        fwd.cmd = stim.fwd_cmds.pop_front();
        beat_value = stim.fwd_values.pop_front();
        beat_count = (int'(fwd.cmd.words) + LANES) / LANES;
        beat_index = 0;
      end
      if (beat_count != 0) begin
        fwd.valid = 1'b1;
        fwd.beat  = 4'(beat_index);
        fwd.last  = (beat_index == beat_count - 1);
        fwd.data  = beat_value[beat_index*SLICE_BITS+:SLICE_BITS];
      end
    end
  end

  // RAM ACCESS THROUGH THE TOP PRIORITY PORT
  // Background traffic on the top priority port takes banks from the unit
  // under test. Its writes stay in words 1000 and up, which no case uses.
  int noise_percent;
  bit noise_allowed;
  bit bench_port_busy;

  initial begin
    forever begin
      @(negedge clk);
      if (!bench_port_busy) begin
        mul_port.rd_req  = noise_allowed && ($urandom_range(0, 99) < noise_percent);
        mul_port.rd_addr = ctx_addr_t'($urandom_range(0, CTX_WORDS - 1));
        mul_port.rd_mask = 8'($urandom());
        mul_port.wr_req  = noise_allowed && ($urandom_range(0, 99) < noise_percent / 2);
        mul_port.wr_addr = ctx_addr_t'($urandom_range(1000, 1016));
        mul_port.wr_mask = 8'($urandom());
        for (int k = 0; k < LANES; k++) mul_port.wr_data[k] = WORD_BITS'({$urandom(), $urandom()});
      end
    end
  end

  task automatic ram_write(input int unsigned addr, input int unsigned words, input big_t value);
    bench_port_busy = 1'b1;
    mul_port.rd_req = 1'b0;
    for (int unsigned base = 0; base < words; base += LANES) begin
      @(negedge clk);
      mul_port.wr_req  = 1'b1;
      mul_port.wr_addr = ctx_addr_t'(addr + base);
      for (int unsigned k = 0; k < LANES; k++) begin
        mul_port.wr_mask[k] = (base + k < words);
        mul_port.wr_data[k] = value[(base+k)*WORD_BITS+:WORD_BITS];
      end
    end
    @(negedge clk);
    mul_port.wr_req = 1'b0;
    bench_port_busy = 1'b0;
  endtask

  task automatic ram_read(input int unsigned addr, input int unsigned words, output big_t value);
    value = '0;
    bench_port_busy = 1'b1;
    mul_port.wr_req = 1'b0;
    for (int unsigned base = 0; base < words; base += LANES) begin
      @(negedge clk);
      mul_port.rd_req  = 1'b1;
      mul_port.rd_addr = ctx_addr_t'(addr + base);
      mul_port.rd_mask = '1;
      @(negedge clk);
      mul_port.rd_req = 1'b0;
      @(negedge clk);
      for (int unsigned k = 0; k < LANES; k++) begin
        if (base + k < words) value[(base+k)*WORD_BITS+:WORD_BITS] = mul_port.rd_data[k];
      end
    end
    bench_port_busy = 1'b0;
  endtask

  // WATCHDOG
  // A case that hangs ends the run with a verdict instead of a wall-clock kill
  longint unsigned case_start;
  longint unsigned longest_case;
  longint unsigned watchdog_cycles;
  string case_name;

  always @(posedge clk) begin
    if (cycle - case_start > watchdog_cycles) begin
      $display("TEST %s FAIL watchdog after %0d cycles", case_name, watchdog_cycles);
      $display("TEST addsub_run FAIL stopped by the watchdog");
      $finish;
    end
  end

  // CASE RUNNER
  string failure;
  int fd;
  int cases_run;
  int measure_count;
  string measure_kind;
  int unsigned tags_used[$];
  logic tag_writes[32];
  logic tag_aborted[32];
  logic expect_flag_valid;
  logic expect_flag;

  function automatic void fail(input string reason);
    if (failure == "") failure = reason;
  endfunction

  task automatic wait_idle();
    int stable;
    int guard;
    stable = 0;
    guard  = 0;
    while (stable < 4) begin
      @(posedge clk);
      guard++;
      if (pending_cmds == 0 && pending_digits == 0 && pending_fwd == 0 && idle && !as_cmd.valid)
        stable++;
      else stable = 0;
      if (guard > 20000) begin
        fail("time-out waiting for idle");
        return;
      end
    end
  endtask

  task automatic check_events();
    foreach (tags_used[i]) begin
      int unsigned t = tags_used[i];
      if (rel_count[t] != (tag_aborted[t] ? 0 : 1))
        fail($sformatf("tag %0d: %0d release events", t, rel_count[t]));
      if (wb_count[t] != ((tag_writes[t] && !tag_aborted[t]) ? 1 : 0))
        fail($sformatf("tag %0d: %0d write-back events", t, wb_count[t]));
    end
    if (expect_flag_valid) begin
      if (flag_count != 1) fail($sformatf("%0d flag events", flag_count));
      else if (last_flag !== expect_flag)
        fail($sformatf("flag %0d, expected %0d", last_flag, expect_flag));
    end else if (flag_count != 0) begin
      fail("unexpected flag event");
    end
  endtask

  task automatic report_measure();
    longint unsigned first_accept;
    longint unsigned last_accept;
    longint unsigned last_wb;
    longint unsigned first_wb;
    real value;
    if (measure_kind == "" || noise_percent > 0) return;
    first_accept = accept_cycle[tags_used[0]];
    last_accept = accept_cycle[tags_used[tags_used.size()-1]];
    last_wb = wb_cycle[tags_used[tags_used.size()-1]];
    if (measure_kind == "info") begin
      value = real'(last_wb - first_accept + 1);
      $display("MEASURE %s issue_to_dependent_issue_cycles %0.1f (no target)", case_name, value);
    end else if (measure_kind == "latency") begin
      // The dependent command is taken at once and holds its first read until
      // the bypass can serve it. A unit that reads the RAM can issue the cycle
      // after the first command's write-back event.
      first_wb = wb_cycle[tags_used[0]];
      value = real'(step_cycle[tags_used[tags_used.size()-1]] - first_accept);
      $display("MEASURE %s issue_to_dependent_issue_cycles %0.1f (target <= 6)", case_name, value);
      $display("MEASURE %s issue_to_dependent_accept_cycles %0.1f (no target)", case_name,
               real'(last_accept - first_accept));
      $display("MEASURE %s issue_to_ram_reader_issue_cycles %0.1f (no target)", case_name,
               real'(first_wb - first_accept + 1));
      if (value > 6.0) fail($sformatf("latency %0.1f cycles exceeds 6", value));
    end else begin
      value = real'(last_accept - first_accept) / real'(measure_count - 1);
      $display("MEASURE %s cycles_per_command %0.2f", case_name, value);
      if (case_name.substr(0, 13) == "throughput_ad" && value > 2.0)
        fail($sformatf("two-operand issue interval %0.2f cycles exceeds 2", value));
      if (case_name.substr(0, 13) == "throughput_co" && value > 1.0)
        fail($sformatf("one-operand issue interval %0.2f cycles exceeds 1", value));
    end
  endtask

  // RESIDUE
  // Nothing of the job stays in the unit after a clear or an abort. The first
  // step register is left out, because it follows the idle command view every
  // cycle, from public fields and the wiped digit.
  task automatic check_residue();
    @(negedge clk);
    if (|{u_dut.m1_beat, u_dut.m2_beat, u_dut.bypass_data, u_dut.a_hold, u_dut.scan_hold})
      fail("operand registers hold data");
    if (u_dut.dig_q != '0 || u_dut.dig_bit_q || u_dut.m2_item != '0 || u_dut.s1_item != '0)
      fail("digit or step registers hold data");
    if (|{
          u_dut.u_arith.p_sum0,
          u_dut.u_arith.p_sum1,
          u_dut.u_arith.q_sum0,
          u_dut.u_arith.q_sum1,
          u_dut.u_arith.p_carry_q,
          u_dut.u_arith.q_carry_q,
          u_dut.u_arith.nonzero_q,
          u_dut.u_arith.s1_nonzero,
          u_dut.u_arith.s1_neg_sel
        })
      fail("sum registers hold data");
    if (|{u_dut.u_slots.slot_p, u_dut.u_slots.slot_q, u_dut.u_slots.slot_take})
      fail("result slots hold data");
  endtask

  task automatic run_case();
    string keyword;
    int unsigned sel;
    int unsigned words;
    int unsigned addr;
    int unsigned op;
    int unsigned f_dst;
    int unsigned f_a;
    int unsigned f_b;
    int unsigned f_words;
    int unsigned f_imm;
    int unsigned f_tag;
    int unsigned negative;
    int unsigned magnitude;
    int unsigned bit_value;
    int code;
    int after_tag;
    big_t value;
    big_t observed;
    as_cmd_t c;
    mul_cmd_t m;

    failure   = "";
    after_tag = -1;
    tags_used.delete();
    measure_kind = "";
    expect_flag_valid = 1'b0;
    for (int t = 0; t < 32; t++) begin
      rel_count[t] = 0;
      wb_count[t] = 0;
      step_seen[t] = 1'b0;
      tag_writes[t] = 1'b0;
      tag_aborted[t] = 1'b0;
    end
    noise_allowed = (noise_percent > 0);
    flag_count = 0;

    forever begin
      code = $fscanf(fd, "%s", keyword);
      if (code != 1) begin
        fail("unexpected end of the case file");
        return;
      end
      case (keyword)
        "MOD": begin
          code = $fscanf(fd, "%d %d %h", sel, words, value);
          for (int j = 0; j < MOD_SLICES; j++) modulus[sel][j] = value[j*SLICE_BITS+:SLICE_BITS];
        end
        "MEM": begin
          code = $fscanf(fd, "%d %d %h", addr, words, value);
          ram_write(addr, words, value);
        end
        "DIGIT": begin
          digit_t d;
          code = $fscanf(fd, "%d %d %d", negative, magnitude, bit_value);
          d.negative = 1'(negative);
          d.magnitude = 4'(magnitude);
          stim.digits.push_back(d);
          stim.digit_bits.push_back(1'(bit_value));
          pending_digits++;
        end
        "CMD": begin
          code = $fscanf(fd, "%d %d %d %d %d %d %d %d", op, f_dst, f_a, f_b, sel, f_words, f_imm,
                         f_tag);
          c.op = as_op_e'(op);
          c.dst = ctx_addr_t'(f_dst);
          c.src_a = ctx_addr_t'(f_a);
          c.src_b = ctx_addr_t'(f_b);
          c.mod_sel = 1'(sel);
          c.words = words_t'(f_words);
          c.imm = 10'(f_imm);
          c.tag = tag_t'(f_tag);
          tags_used.push_back(f_tag);
          tag_writes[f_tag] = !(c.op inside {AS_CMP});
          stim.cmds.push_back(c);
          stim.cmd_after.push_back(after_tag);
          after_tag = -1;
          pending_cmds++;
        end
        "FWD": begin
          code = $fscanf(fd, "%d %d %d %d %d %d %h", op, f_dst, f_a, sel, f_words, f_tag, value);
          m = '0;
          m.op = mul_op_e'(op);
          m.dst = ctx_addr_t'(f_dst);
          m.src_c = ctx_addr_t'(f_a);
          m.mod_sel = 1'(sel);
          m.words = words_t'(f_words);
          m.tag = tag_t'(f_tag);
          tags_used.push_back(f_tag);
          tag_writes[f_tag] = 1'b1;
          stim.fwd_cmds.push_back(m);
          stim.fwd_values.push_back(value);
          pending_fwd++;
        end
        "WAIT": begin
          wait_idle();
        end
        "EXPECT": begin
          code = $fscanf(fd, "%d %d %h", addr, words, value);
          ram_read(addr, words, observed);
          if (observed != value) begin
            for (int unsigned w = 0; w < words; w++) begin
              if (observed[w*WORD_BITS+:WORD_BITS] != value[w*WORD_BITS+:WORD_BITS]) begin
                fail($sformatf(
                     "word %0d at %0d: %h, expected %h",
                     w,
                     addr + w,
                     observed[w*WORD_BITS+:WORD_BITS],
                     value[w*WORD_BITS+:WORD_BITS]
                     ));
                break;
              end
            end
          end
        end
        "AFTER": begin
          code = $fscanf(fd, "%d", after_tag);
        end
        "FLAG": begin
          code = $fscanf(fd, "%d", bit_value);
          expect_flag_valid = 1'b1;
          expect_flag = 1'(bit_value);
        end
        "MEASURE": begin
          code = $fscanf(fd, "%s %d", measure_kind, measure_count);
          noise_allowed = 1'b0;
        end
        "ABORT": begin
          int unsigned delay;
          code = $fscanf(fd, "%d", delay);
          while (pending_cmds != 0) @(posedge clk);
          repeat (delay) @(posedge clk);
          @(negedge clk);
          abort = 1'b1;
          @(negedge clk);
          abort = 1'b0;
          foreach (tags_used[i]) tag_aborted[tags_used[i]] = 1'b1;
        end
        "RESIDUE": begin
          check_residue();
        end
        "END": begin
          check_events();
          report_measure();
          return;
        end
        default: begin
          fail($sformatf("unknown keyword %s", keyword));
          return;
        end
      endcase
    end
  endtask

  initial begin
    string path;
    string keyword;
    int code;
    mul_port.rd_req = 1'b0;
    mul_port.rd_addr = '0;
    mul_port.rd_mask = '0;
    mul_port.wr_req = 1'b0;
    mul_port.wr_addr = '0;
    mul_port.wr_mask = '0;
    mul_port.wr_data = '0;
    pending_cmds = 0;
    pending_digits = 0;
    pending_fwd = 0;
    top_port_refusals = 0;
    bench_port_busy = 1'b0;
    if (!$value$plusargs("noise=%d", noise_percent)) noise_percent = 0;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 100000;
    case_name = "addsub_setup";
    case_start = 0;
    longest_case = 0;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("TEST addsub_setup FAIL no +cases file given");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST addsub_setup FAIL cannot open %s", path);
      $finish;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    forever begin
      code = $fscanf(fd, "%s", keyword);
      if (code != 1 || keyword == "DONE") break;
      if (keyword != "CASE") begin
        $display("TEST addsub_parse FAIL unexpected line start %s", keyword);
        break;
      end
      code = $fscanf(fd, "%s", case_name);
      case_start = cycle;
      run_case();
      if (cycle - case_start > longest_case) longest_case = cycle - case_start;
      cases_run++;
      if (noise_percent > 0) case_name = {"noisy_", case_name};
      if (failure == "") $display("TEST %s PASS", case_name);
      else $display("TEST %s FAIL %s", case_name, failure);
      if (failure != "" && failure.substr(0, 7) == "time-out") begin
        $display("TEST addsub_run FAIL stopped after a time-out");
        break;
      end
    end
    if (top_port_refusals != 0)
      $display(
          "TEST addsub_bench_port FAIL top priority port refused %0d times", top_port_refusals
      );
    $display("addsub bench: %0d reads served by the bypass, %0d of them from a slot just written",
             bypass_reads, late_bypass_reads);
    if (bypass_reads == 0) $display("TEST addsub_bypass_used FAIL no read took the bypass");
    $display(
        "addsub bench: %0d cases, word bits %0d, noise %0d%%, %0d reads and %0d writes refused, longest case %0d cycles",
        cases_run, WORD_BITS, noise_percent, read_refusals, write_refusals, longest_case);
    if (noise_percent > 0 && (read_refusals == 0 || write_refusals == 0))
      $display("TEST addsub_noise_effective FAIL no refusals seen under noise");
    $finish;
  end

endmodule
