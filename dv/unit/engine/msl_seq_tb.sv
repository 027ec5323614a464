// Sequencer bench: runs microcode programs on one engine and compares whole context images
module msl_seq_tb;
  import msl_pkg::*;
  import msl_ucode_pkg::*;

  localparam int unsigned TIMEOUT = 200_000;
  localparam int unsigned ACC_X = REG_ECDSA_SIGN_P256_ACC;
  localparam int unsigned ACC_BANK = ACC_X % CTX_BANKS;
  localparam int unsigned ACC_ROW = ACC_X / CTX_BANKS;
  localparam int unsigned CORRUPT_PC = LABEL_ECDSA_SIGN_P256_CURVE_CHECK;

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // CYCLE WATCHDOG
  // A hang anywhere in the bench ends the run with a failing verdict.
  longint unsigned watchdog_limit = 20_000_000;

  initial void'($value$plusargs("watchdog=%d", watchdog_limit));

  always @(posedge clk) begin
    if (cycle == watchdog_limit) begin
      $display("TEST seq_watchdog FAIL no end after %0d cycles", watchdog_limit);
      $finish;
    end
  end

  msl_eng_if #(.WORD_BITS(64)) eng ();

  msl_engine #(
      .WORD_BITS(64),
      .LANES    (8)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .eng  (eng.engine)
  );

  // CONTEXT BACKDOOR
  // The image is copied from the bank models on request only, to keep the run fast
  logic [63:0] image           [NUM_CTX][CTX_WORDS];
  logic        snap_req = 1'b0;
  int          trace_fd = 0;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_peek_ctx
    for (genvar b = 0; b < CTX_BANKS; b++) begin : g_peek_bank
      always @(posedge clk) begin
        if (snap_req || trace_fd != 0) begin
          for (int row = 0; row < CTX_WORDS / CTX_BANKS; row++) begin
            image[c][row*CTX_BANKS+b] <= dut.u_opram.g_ctx[c].g_bank[b].u_ram.g_model.storage[row];
          end
        end
      end
    end
  end

  task automatic snapshot();
    snap_req <= 1'b1;
    @(posedge clk);
    snap_req <= 1'b0;
    #1;
  endtask

  // Flips bit 0 of the accumulator X in the running context with a force and release,
  // so the RAM keeps the corrupted word. It runs as the sync ahead of the check ends,
  // when no command is in flight.
  task automatic corrupt_acc(input logic ctx);
    logic [63:0] value;
    if (ctx) begin
      value = dut.u_opram.g_ctx[1].g_bank[ACC_BANK].u_ram.g_model.storage[ACC_ROW] ^ 64'd1;
      force dut.u_opram.g_ctx[1].g_bank[ACC_BANK].u_ram.g_model.storage[ACC_ROW] = value;
      #1 release dut.u_opram.g_ctx[1].g_bank[ACC_BANK].u_ram.g_model.storage[ACC_ROW];
    end else begin
      value = dut.u_opram.g_ctx[0].g_bank[ACC_BANK].u_ram.g_model.storage[ACC_ROW] ^ 64'd1;
      force dut.u_opram.g_ctx[0].g_bank[ACC_BANK].u_ram.g_model.storage[ACC_ROW] = value;
      #1 release dut.u_opram.g_ctx[0].g_bank[ACC_BANK].u_ram.g_model.storage[ACC_ROW];
    end
  endtask

  // WRITES AFTER AN ABORT
  logic after_abort = 1'b0;
  int   late_writes = 0;

  // Job state the sequencer was in when it saw the abort
  int   abort_seen_state = -1;

  always @(posedge clk) begin
    if (eng.abort) abort_seen_state <= int'(dut.u_seq.state);
  end

  // The program's own end, before the padding to its fixed length
  logic            fetch_enable_q = 1'b0;
  longint unsigned work_end = 0;

  always @(posedge clk) begin
    fetch_enable_q <= dut.u_seq.fetch_enable;
    if (fetch_enable_q && !dut.u_seq.fetch_enable && !dut.u_seq.aborted) work_end <= cycle;
  end

  always @(posedge clk) begin
    if (dut.unit_abort) after_abort <= 1'b1;
    if (eng.start) after_abort <= 1'b0;
    if (after_abort && ((dut.mul_port.wr_req && dut.mul_port.wr_gnt) ||
                        (dut.as_port.wr_req && dut.as_port.wr_gnt) ||
                        (dut.sc_port.wr_req && dut.sc_port.wr_gnt))) begin
      late_writes <= late_writes + 1;
    end
  end

  // TRACE
  // With +trace, every issue, release and write-back is logged with its cycle and tag,
  // and every write-back with the value that landed
  int unsigned tag_pc[32];
  int unsigned tag_dst[32];
  int unsigned tag_len[32];
  logic [31:0] wb_pending = '0;
  logic [31:0] wb_landed = '0;  // the image copy lags the RAM by a cycle

  always @(posedge clk) begin
    if (trace_fd != 0) begin
      for (int t = 0; t < 32; t++) begin
        if (wb_landed[t]) begin
          $fwrite(trace_fd, "V %0d %0d %0d", cycle, tag_pc[t], tag_dst[t]);
          for (int w = int'(tag_len[t]) - 1; w >= 0; w--) begin
            $fwrite(trace_fd, " %h", image[dut.u_seq.job_ctx][tag_dst[t]+w]);
          end
          $fwrite(trace_fd, "\n");
        end
      end
      wb_landed  <= wb_pending;
      wb_pending <= '0;
      if (dut.u_seq.issue) begin
        tag_pc[dut.u_seq.next_tag]  <= dut.u_seq.decoded.pc;
        tag_dst[dut.u_seq.next_tag] <= dut.u_seq.instr.dst;
        tag_len[dut.u_seq.next_tag] <= (dut.u_seq.issue_wr != '0) ? dut.u_seq.instr.words + 1 : 0;
        $fwrite(trace_fd, "I %0d %0d %0d\n", cycle, dut.u_seq.decoded.pc, dut.u_seq.next_tag);
      end
      if (dut.mul_if.rel_valid) $fwrite(trace_fd, "R %0d %0d\n", cycle, dut.mul_if.rel_tag);
      if (dut.as_if.rel_valid) $fwrite(trace_fd, "R %0d %0d\n", cycle, dut.as_if.rel_tag);
      if (dut.sc_if.rel_valid) $fwrite(trace_fd, "R %0d %0d\n", cycle, dut.sc_if.rel_tag);
      if (dut.mul_if.wb_valid) begin
        $fwrite(trace_fd, "W %0d %0d\n", cycle, dut.mul_if.wb_tag);
        wb_pending[dut.mul_if.wb_tag] <= 1'b1;
      end
      if (dut.as_if.wb_valid) begin
        $fwrite(trace_fd, "W %0d %0d\n", cycle, dut.as_if.wb_tag);
        wb_pending[dut.as_if.wb_tag] <= 1'b1;
      end
      if (dut.sc_if.wb_valid) $fwrite(trace_fd, "W %0d %0d\n", cycle, dut.sc_if.wb_tag);
    end
  end

  // STAGING PORT
  task automatic zeroize(input logic ctx);
    eng.zeroize[ctx] <= 1'b1;
    @(posedge clk);
    eng.zeroize[ctx] <= 1'b0;
    while (!eng.zeroize_done[ctx]) @(posedge clk);
  endtask

  task automatic stage_word(input logic ctx, input int unsigned addr, input logic [63:0] value);
    eng.st_wr_valid   <= 1'b1;
    eng.st_wr_ctx     <= ctx;
    eng.st_wr_addr    <= ctx_addr_t'(addr);
    eng.st_wr_mask    <= 8'h01;
    eng.st_wr_data    <= '0;
    eng.st_wr_data[0] <= value;
    @(posedge clk);
  endtask

  function automatic int program_length(input int op, input int size);
    for (int i = 0; i < NUM_PROGRAMS; i++) begin
      if (int'(UCODE_PROGRAMS[i].op) == op && int'(UCODE_PROGRAMS[i].size) == size) begin
        return int'(UCODE_PROGRAMS[i].length);
      end
    end
    return -1;
  endfunction

  // CASES
  typedef struct {
    string       name;
    int          op;
    int          size;
    int          status;
    int          abort_after;
    int          reset_after;
    int          corrupt;
    int          abort_state;      // abort once the sequencer reaches this job state
    int          together;         // ready with the next case in the same cycle
    int unsigned stage_addr[$];
    logic [63:0] stage_value[$];
    logic [63:0] expect_image[$];
  } case_t;

  int failures = 0;
  longint unsigned sign_cycles[$];
  longint unsigned sign_total = 0;

  function automatic int read_case(input int fd, output case_t item);
    string kind;
    int unsigned addr;
    logic [63:0] value;
    int count;
    item.name = "";
    item.op = 0;
    item.size = 0;
    item.status = 0;
    item.abort_after = 0;
    item.reset_after = 0;
    item.corrupt = 0;
    item.abort_state = 0;
    item.together = 0;
    item.stage_addr = {};
    item.stage_value = {};
    item.expect_image = {};
    count = $fscanf(fd, "%s", kind);
    if (count != 1) return 0;
    if (kind != "case") $fatal(1, "case file: expected a case line, found %s", kind);
    count = $fscanf(
        fd,
        "%s %d %d %d %d %d %d %d %d",
        item.name,
        item.op,
        item.size,
        item.status,
        item.abort_after,
        item.reset_after,
        item.corrupt,
        item.abort_state,
        item.together
    );
    if (count != 9) $fatal(1, "case file: bad case line");
    forever begin
      count = $fscanf(fd, "%s", kind);
      if (count != 1) $fatal(1, "case file: ends inside case %s", item.name);
      if (kind == "end") break;
      count = $fscanf(fd, "%d %h", addr, value);
      if (count != 2) $fatal(1, "case file: bad %s line in %s", kind, item.name);
      if (kind == "stage") begin
        item.stage_addr.push_back(addr);
        item.stage_value.push_back(value);
      end else if (kind == "expect") begin
        if (addr != item.expect_image.size()) $fatal(1, "case file: image out of order");
        item.expect_image.push_back(value);
      end else begin
        $fatal(1, "case file: unknown line %s", kind);
      end
    end
    return 1;
  endfunction

  task automatic stage_case(input case_t item, input logic ctx, output logic landed);
    zeroize(ctx);
    foreach (item.stage_addr[i]) stage_word(ctx, item.stage_addr[i], item.stage_value[i]);
    eng.st_wr_valid <= 1'b0;
    snapshot();
    landed = 1'b1;
    foreach (item.stage_addr[i]) begin
      if (image[ctx][item.stage_addr[i]] !== item.stage_value[i]) begin
        $display("TEST %s FAIL staged word %0d did not land", item.name, item.stage_addr[i]);
        failures++;
        landed = 1'b0;
        return;
      end
    end
    eng.ctx_op[ctx]   <= opcode_e'(item.op);
    eng.ctx_size[ctx] <= size_e'(item.size);
  endtask

  // VERDICT OF ONE JOB
  task automatic judge(input case_t item, input logic ctx, input logic finished,
                       input logic finished_ctx, input eng_status_e finished_status,
                       input longint unsigned started, input longint unsigned cycles,
                       input longint unsigned work, input string order);
    int length;
    int mismatches;
    string reason;

    snapshot();
    if ($test$plusargs("dump")) begin
      int dump;
      dump = $fopen({item.name, ".img"}, "w");
      foreach (image[ctx][addr]) $fdisplay(dump, "%0d %h", addr, image[ctx][addr]);
      $fclose(dump);
    end

    reason = order;
    length = program_length(item.op, item.size);
    if (finished && item.expect_image.size() != 0) begin
      mismatches = 0;
      foreach (item.expect_image[addr]) begin
        if (image[ctx][addr] !== item.expect_image[addr]) begin
          if (mismatches < 8) begin
            $display("  %s word %0d: got %h, expected %h", item.name, addr, image[ctx][addr],
                     item.expect_image[addr]);
          end
          mismatches++;
        end
      end
      if (mismatches != 0) reason = $sformatf("%0d context words differ", mismatches);
    end
    if (!finished) begin
      reason = $sformatf("no done within %0d cycles", TIMEOUT);
    end else if (finished_ctx != ctx) begin
      reason = "done on the wrong context";
    end else if (int'(finished_status) != item.status) begin
      reason = $sformatf("status %0d, expected %0d", finished_status, item.status);
    end else if (item.abort_after == 0 && item.abort_state == 0 && length >= 0 &&
                 cycles != longint'(length)) begin
      reason = $sformatf("took %0d cycles, program length is %0d", cycles, length);
    end else if ((item.abort_after > 0 || item.abort_state > 0) && late_writes != 0) begin
      reason = $sformatf("%0d unit writes after the abort", late_writes);
    end else if (item.abort_state > 0 && abort_seen_state != item.abort_state) begin
      reason = $sformatf("abort seen in job state %0d, expected %0d", abort_seen_state,
                         item.abort_state);
    end

    // Constant time is judged on the program's own end, which the padding would hide
    if (item.op == int'(OP_ECDSA_SIGN)) begin
      sign_cycles.push_back(work - started);
      if (cycles > sign_total) sign_total = cycles;
    end
    if (work > started) begin
      $display("  %s: %0d cycles, program end at %0d", item.name, cycles, work - started);
    end else begin
      $display("  %s: %0d cycles", item.name, cycles);
    end

    if (trace_fd != 0) $fwrite(trace_fd, "C %s %0d\n", item.name, started);
    if (reason == "") begin
      $display("TEST %s PASS", item.name);
    end else begin
      $display("TEST %s FAIL %s", item.name, reason);
      failures++;
    end
  endtask

  task automatic run_case(input case_t item, input logic ctx);
    longint unsigned started;
    logic landed;
    logic finished;
    logic reset_seen;
    logic finished_ctx;
    eng_status_e finished_status;

    stage_case(item, ctx, landed);
    if (!landed) return;
    eng.ctx_ready[ctx] <= 1'b1;
    do @(posedge clk); while (!(eng.start && eng.start_ctx == ctx));
    eng.ctx_ready[ctx] <= 1'b0;
    started = cycle;
    late_writes = 0;
    abort_seen_state = -1;
    reset_seen = 1'b0;

    fork
      begin
        if (item.abort_after > 0) begin
          repeat (item.abort_after) @(posedge clk);
          eng.abort <= 1'b1;
          @(posedge clk);
          eng.abort <= 1'b0;
        end
      end
      begin
        if (item.abort_state > 0) begin
          while (int'(dut.u_seq.state) != item.abort_state && !eng.done) @(posedge clk);
          eng.abort <= 1'b1;
          @(posedge clk);
          eng.abort <= 1'b0;
        end
      end
      begin
        if (item.corrupt != 0) begin
          do
          @(posedge clk);
          while (!(dut.u_seq.decode_valid && dut.u_seq.ctl_done &&
                   int'(dut.u_seq.decoded.pc) == CORRUPT_PC - 1));
          corrupt_acc(ctx);
        end
      end
      begin
        if (item.reset_after > 0) begin
          repeat (item.reset_after) @(posedge clk);
          rst_n <= 1'b0;
          repeat (4) @(posedge clk);
          rst_n <= 1'b1;
          repeat (4) @(posedge clk);
          reset_seen = 1'b1;
        end
      end
      begin
        while (!eng.done && !reset_seen && cycle - started < TIMEOUT) @(posedge clk);
      end
    join

    // A reset in mid-job drops the job: no done, and an idle engine afterwards
    if (item.reset_after > 0) begin
      if (eng.busy || eng.remaining != '0) begin
        $display("TEST %s FAIL engine not idle after a reset in mid-job", item.name);
        failures++;
      end else begin
        $display("TEST %s PASS", item.name);
      end
      return;
    end

    finished = eng.done;
    finished_ctx = eng.done_ctx;
    finished_status = eng.done_status;
    judge(item, ctx, finished, finished_ctx, finished_status, started, cycle - started, work_end,
          "");
  endtask

  // TWO CONTEXTS READY TOGETHER
  // The first case is staged on ctx, which the engine did not run last, so it must start
  // first. The second starts once the first is done.
  task automatic run_pair(input case_t first, input case_t second, input logic ctx);
    logic landed_first;
    logic landed_second;
    logic job_ctx[2];
    logic finished[2];
    logic finished_ctx[2];
    eng_status_e finished_status[2];
    longint unsigned started[2];
    longint unsigned cycles[2];
    longint unsigned work[2];
    string order;

    stage_case(first, ctx, landed_first);
    stage_case(second, ~ctx, landed_second);
    if (!landed_first || !landed_second) return;
    late_writes = 0;
    eng.ctx_ready <= '1;
    for (int job = 0; job < 2; job++) begin
      started[job] = cycle;
      do @(posedge clk); while (!eng.start && cycle - started[job] < TIMEOUT);
      job_ctx[job] = eng.start_ctx;
      eng.ctx_ready[eng.start_ctx] <= 1'b0;
      started[job] = cycle;
      while (!eng.done && cycle - started[job] < TIMEOUT) @(posedge clk);
      finished[job] = eng.done;
      finished_ctx[job] = eng.done_ctx;
      finished_status[job] = eng.done_status;
      cycles[job] = cycle - started[job];
      work[job] = work_end;
    end
    eng.ctx_ready <= '0;

    order = "";
    if (job_ctx[0] != ctx || job_ctx[1] == ctx)
      order = $sformatf("contexts started in the order %0d, %0d", job_ctx[0], job_ctx[1]);
    judge(first, ctx, finished[0], finished_ctx[0], finished_status[0], started[0], cycles[0],
          work[0], order);
    judge(second, ~ctx, finished[1], finished_ctx[1], finished_status[1], started[1], cycles[1],
          work[1], order);
  endtask

  initial begin
    string path;
    string trace_path;
    int fd;
    case_t item;
    logic ctx;

    rst_n           = 1'b0;
    eng.ctx_ready   = '0;
    eng.ctx_op      = '{default: OP_ECDSA_SIGN};
    eng.ctx_size    = '{default: SZ_P256};
    eng.abort       = 1'b0;
    eng.st_wr_valid = 1'b0;
    eng.st_wr_ctx   = 1'b0;
    eng.st_wr_addr  = '0;
    eng.st_wr_mask  = '0;
    eng.st_wr_data  = '0;
    eng.st_rd_valid = 1'b0;
    eng.st_rd_ctx   = 1'b0;
    eng.st_rd_addr  = '0;
    eng.zeroize     = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (!$value$plusargs("cases=%s", path)) $fatal(1, "missing +cases=<file>");
    if ($value$plusargs("trace=%s", trace_path)) trace_fd = $fopen(trace_path, "w");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    // The engine owns context 0 out of reset, so staging starts on context 1
    ctx = 1'b1;
    while (read_case(
        fd, item
    )) begin
      if (item.together != 0) begin
        case_t partner;
        if (!read_case(fd, partner)) $fatal(1, "case file: %s has no partner", item.name);
        run_pair(item, partner, ctx);
      end else begin
        run_case(item, ctx);
        ctx = ~ctx;
      end
    end
    $fclose(fd);

    if (sign_cycles.size() > 1) begin
      longint unsigned low;
      longint unsigned high;
      low  = sign_cycles.min() [0];
      high = sign_cycles.max() [0];
      $display("  P-256 sign program end: %0d..%0d cycles over %0d runs", low, high,
               sign_cycles.size());
      if (low == high) $display("TEST sign_constant_cycles PASS");
      else $display("TEST sign_constant_cycles FAIL spread of %0d cycles", high - low);
      $display("  P-256 sign dispatch to done: %0d cycles", sign_total);
      if (sign_total <= 60_000) $display("TEST sign_cycle_budget PASS");
      else $display("TEST sign_cycle_budget FAIL %0d cycles, budget 60000", sign_total);
    end
    $finish;
  end

endmodule
