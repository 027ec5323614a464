// Unit testbench of msl_mmul
module tb_mmul;
  import msl_pkg::*;

  parameter int unsigned WORD_BITS = 64;
  parameter int unsigned LANES = 8;
  parameter int unsigned SEED = 1;
  parameter int unsigned SMALL_SLOTS = 12;
  parameter int unsigned LARGE_SLOTS = 2;
  parameter int unsigned SMALL_WORDS = 16;
  parameter int unsigned MAX_WORDS = 64;

  localparam int unsigned ROW = CTX_BANKS;
  localparam int unsigned MAX_REGS = 40;
  localparam int unsigned TAGS = 1 << TAG_BITS;

  typedef int value_t;  // handle of a value held by the reference model
  typedef logic [WORD_BITS-1:0] word_t;

  import "DPI-C" function void mmul_seed(input int seed);
  import "DPI-C" function void mmul_reset_values();
  import "DPI-C" function int mmul_new_modulus(input int bits);
  import "DPI-C" function int mmul_new_operand(
    input int modulus,
    input int kind,
    input int word_bits,
    input int words
  );
  import "DPI-C" function int mmul_new_zero();
  import "DPI-C" function longint unsigned mmul_word(
    input int value,
    input int index,
    input int word_bits
  );
  import "DPI-C" function void mmul_set_word(
    input int value,
    input int index,
    input int word_bits,
    input longint unsigned word
  );
  import "DPI-C" function int mmul_addsub(
    input int product,
    input int addend,
    input int modulus,
    input int subtract
  );
  import "DPI-C" function longint unsigned mmul_n_prime(
    input int modulus,
    input int word_bits
  );
  import "DPI-C" function int mmul_check(
    input int a,
    input int b,
    input int modulus,
    input int got,
    input int word_bits,
    input int words
  );

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n;
  logic   abort;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // WATCHDOG
  // A busy unit without a single event for STALL_LIMIT cycles has hung, and a run past
  // CYCLE_LIMIT has lost its way. Either ends the run with a failing verdict.
  localparam longint STALL_LIMIT = 50000;
  localparam longint CYCLE_LIMIT = 40000000;
  longint last_progress = 0;

  always @(posedge clk) begin
    if (!rst_n || idle || cmd_if.rel_valid || cmd_if.wb_valid || (ram_if.rd_req && ram_if.rd_gnt)
        || (ram_if.wr_req && ram_if.wr_gnt) || (fwd_if.valid && fwd_if.ready)) begin
      last_progress <= cycle;
    end else if (cycle - last_progress > STALL_LIMIT) begin
      $display("TEST mmul-watchdog FAIL no event for %0d cycles, at cycle %0d", STALL_LIMIT, cycle);
      $finish;
    end
    if (cycle > CYCLE_LIMIT) begin
      $display("TEST mmul-watchdog FAIL run longer than %0d cycles", CYCLE_LIMIT);
      $finish;
    end
  end

  // ABORT TRIGGER
  // Once armed, abort is raised for one cycle as soon as a slot is seen in abort_state (or every
  // slot is busy, for ALL_BUSY). The slot states present in the abort cycle are recorded.
  localparam logic [2:0] STATE_LOAD = 3'd1;
  localparam logic [2:0] STATE_RUN = 3'd2;
  localparam logic [2:0] STATE_FINISH = 3'd3;
  localparam logic [2:0] STATE_DONE = 3'd4;
  localparam logic [2:0] STATE_HOLD = 3'd5;
  localparam logic [2:0] ALL_BUSY = 3'd7;

  bit         abort_armed = 1'b0;
  bit         abort_fired = 1'b0;
  logic [2:0] abort_state;
  bit   [7:0] abort_seen;
  bit         abort_all_busy;

  always @(posedge clk) begin
    bit hit;
    bit all_busy;
    if (abort && abort_fired) begin
      all_busy = 1'b1;
      foreach (dut.slot_state_bits[slot]) begin
        abort_seen[dut.slot_state_bits[slot]] = 1'b1;
        if (dut.slot_state_bits[slot] == 3'd0) all_busy = 1'b0;
      end
      abort_all_busy = all_busy;
      abort <= 1'b0;
    end
    if (abort_armed && !abort_fired) begin
      hit = 1'b0;
      all_busy = 1'b1;
      foreach (dut.slot_state_bits[slot]) begin
        if (dut.slot_state_bits[slot] == abort_state) hit = 1'b1;
        if (dut.slot_state_bits[slot] == 3'd0) all_busy = 1'b0;
      end
      if ((abort_state == ALL_BUSY) ? all_busy : hit) begin
        abort <= 1'b1;
        abort_fired = 1'b1;
      end
    end
  end

  // +trace prints progress every 2,000 cycles
  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && (cycle % 2000 == 0)) begin
      $display("cycle %0d idle %0b ready %0b valid %0b records %0d", cycle, idle, cmd_if.ready,
               cmd_if.valid, records.size());
      $fflush();
    end
  end

  msl_unit_if #(.cmd_t(mul_cmd_t)) cmd_if ();
  msl_ram_port_if #(.WORD_BITS(WORD_BITS)) ram_if ();
  msl_fwd_if #(.WORD_BITS(WORD_BITS)) fwd_if ();
  msl_modc_if #(.WORD_BITS(WORD_BITS)) modc_if ();
  logic idle;

  msl_mmul #(
      .WORD_BITS  (WORD_BITS),
      .LANES      (LANES),
      .SMALL_SLOTS(SMALL_SLOTS),
      .LARGE_SLOTS(LARGE_SLOTS),
      .SMALL_WORDS(SMALL_WORDS),
      .MAX_WORDS  (MAX_WORDS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .abort(abort),
      .cmd  (cmd_if),
      .ram  (ram_if),
      .fwd  (fwd_if),
      .modc (modc_if),
      .idle (idle)
  );

  // RANDOM NUMBERS
  bit [63:0] rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(SEED);

  function automatic bit [63:0] next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned pick(input int unsigned limit);
    return int'(next_random() % 64'(limit));
  endfunction

  // ===========================================================================
  // OPERAND RAM MODEL
  // ===========================================================================
  word_t mem[CTX_WORDS];
  int unsigned rd_stall_pct = 0;
  int unsigned wr_stall_pct = 0;
  int unsigned fwd_stall_pct = 0;
  logic rd_gnt_q = 1'b1;
  logic wr_gnt_q = 1'b1;
  logic fwd_ready_q = 1'b1;
  logic read_valid_q[2];
  ctx_addr_t read_addr_q[2];
  logic [ROW-1:0] read_mask_q[2];

  assign ram_if.rd_gnt = rd_gnt_q;
  assign ram_if.wr_gnt = wr_gnt_q;
  assign fwd_if.ready  = fwd_ready_q;

  always @(posedge clk) begin
    rd_gnt_q <= (pick(100) >= rd_stall_pct);
    wr_gnt_q <= (pick(100) >= wr_stall_pct);
    fwd_ready_q <= (pick(100) >= fwd_stall_pct);
    read_valid_q[0] <= ram_if.rd_req && ram_if.rd_gnt;
    read_addr_q[0] <= ram_if.rd_addr;
    read_mask_q[0] <= ram_if.rd_mask;
    read_valid_q[1] <= read_valid_q[0];
    read_addr_q[1] <= read_addr_q[0];
    read_mask_q[1] <= read_mask_q[0];
    if (ram_if.wr_req && ram_if.wr_gnt) begin
      for (int unsigned lane = 0; lane < ROW; lane++) begin
        if (ram_if.wr_mask[lane]) mem[ram_if.wr_addr+ctx_addr_t'(lane)] <= ram_if.wr_data[lane];
      end
    end
  end

  // lanes outside the mask carry junk so that masking in the unit is exercised
  always_comb begin
    for (int unsigned lane = 0; lane < ROW; lane++) begin
      if (read_valid_q[1] && read_mask_q[1][lane]) begin
        ram_if.rd_data[lane] = mem[read_addr_q[1]+ctx_addr_t'(lane)];
      end else begin
        ram_if.rd_data[lane] = {(WORD_BITS / 16) {16'hDEAD}};
      end
    end
  end

  function automatic value_t read_value(input ctx_addr_t addr, input int unsigned count);
    value_t value = mmul_new_zero();
    for (int unsigned word = 0; word < count; word++) begin
      mmul_set_word(value, word, WORD_BITS, 64'(mem[addr+ctx_addr_t'(word)]));
    end
    return value;
  endfunction

  function automatic void write_value(input ctx_addr_t addr, input int unsigned count,
                                      input value_t value);
    for (int unsigned word = 0; word < count; word++) begin
      mem[addr+ctx_addr_t'(word)] = word_t'(mmul_word(value, word, WORD_BITS));
    end
  endfunction

  // ===========================================================================
  // SCOREBOARD
  // ===========================================================================
  class product_record;
    mul_op_e   op;
    int        words;
    value_t    modulus;
    tag_t      tag;
    ctx_addr_t dst;
    ctx_addr_t src_c;
    int        a_reg;
    int        b_reg;
    int        c_reg;
    int        dst_reg;
    bit        a_known;
    bit        b_known;
    value_t    a_value;
    value_t    b_value;
    value_t    c_value;
    int        a_producer;
    int        b_producer;
    bit        rel_seen;
    bit        done_seen;
    bit        discarded;
    value_t    result;
    longint    issue_cycle;
    longint    done_cycle;
  endclass

  class register_file;
    ctx_addr_t addr   [MAX_REGS];
    int        writer [MAX_REGS];
    int        readers[MAX_REGS];
    value_t    value  [MAX_REGS];
    int        modulus[MAX_REGS];
    int        count;

    function void reset_state();
      for (int unsigned index = 0; index < MAX_REGS; index++) begin
        writer[index]  = -1;
        readers[index] = 0;
      end
    endfunction
  endclass

  product_record records              [   $];
  register_file  regs = new();
  int            tag_owner            [TAGS];
  int            errors = 0;
  int            quiet_violations = 0;
  bit            quiet_window = 1'b0;
  value_t        moduli               [   2];
  int            size_words;

  function automatic int unsigned rows_of(input int unsigned words);
    return (words + ROW - 1) / ROW;
  endfunction

  function automatic int free_tags();
    int count = 0;
    for (int unsigned tag = 0; tag < TAGS; tag++) if (tag_owner[tag] < 0) count++;
    return count;
  endfunction

  function automatic void finish_if_complete(input int index);
    product_record record = records[index];
    if (record.rel_seen && record.done_seen && (tag_owner[record.tag] == index)) begin
      tag_owner[record.tag] = -1;
    end
  endfunction

  // EVENT MONITOR
  value_t fwd_value[TAGS];
  int fwd_next_beat[TAGS];

  always @(posedge clk) begin
    if (rst_n) begin
      if (quiet_window && (cmd_if.rel_valid || cmd_if.wb_valid || (ram_if.wr_req && ram_if.wr_gnt)
                           || (fwd_if.valid && fwd_if.ready))) begin
        quiet_violations++;
      end
      if (cmd_if.rel_valid) handle_rel(cmd_if.rel_tag);
      if (cmd_if.wb_valid) handle_wb(cmd_if.wb_tag);
      if (fwd_if.valid && fwd_if.ready) handle_fwd_beat();
    end
  end

  bit ldmod_rel_expected = 1'b0;

  function automatic void handle_rel(input tag_t tag);
    int index = tag_owner[tag];
    product_record record;
    if (ldmod_rel_expected && (index < 0)) begin
      ldmod_rel_expected = 1'b0;
      return;
    end
    if (index < 0) begin
      $display("ERROR rel for idle tag %0d at cycle %0d", tag, cycle);
      errors++;
      return;
    end
    record = records[index];
    if (record.rel_seen) begin
      $display("ERROR second rel for tag %0d", tag);
      errors++;
    end
    record.rel_seen = 1'b1;
    if (record.a_reg >= 0) regs.readers[record.a_reg]--;
    if (record.b_reg >= 0) regs.readers[record.b_reg]--;
    finish_if_complete(index);
  endfunction

  function automatic void handle_wb(input tag_t tag);
    int index = tag_owner[tag];
    product_record record;
    if (index < 0) begin
      $display("ERROR wb for idle tag %0d at cycle %0d", tag, cycle);
      errors++;
      return;
    end
    record = records[index];
    if ((record.op != MUL_AB) || record.done_seen) begin
      $display("ERROR unexpected wb for tag %0d", tag);
      errors++;
      return;
    end
    record.done_seen = 1'b1;
    record.done_cycle = cycle;
    record.result = read_value(record.dst, record.words + 1);
    regs.value[record.dst_reg] = record.result;
    regs.writer[record.dst_reg] = -1;
    finish_if_complete(index);
  endfunction

  function automatic void handle_fwd_beat();
    tag_t tag = fwd_if.cmd.tag;
    int index = tag_owner[tag];
    product_record record;
    if (index < 0) begin
      $display("ERROR fwd beat for idle tag %0d", tag);
      errors++;
      return;
    end
    record = records[index];
    if ((fwd_if.cmd.op != record.op) || (fwd_if.cmd.dst != record.dst)
        || (fwd_if.cmd.src_c != record.src_c) || (fwd_if.cmd.words != words_t'(record.words))
        || (int'(fwd_if.beat) != fwd_next_beat[tag])) begin
      $display("ERROR fwd beat fields for tag %0d", tag);
      errors++;
    end
    if (fwd_next_beat[tag] == 0) fwd_value[tag] = mmul_new_zero();
    for (int unsigned lane = 0; lane < ROW; lane++) begin
      mmul_set_word(fwd_value[tag], int'(fwd_if.beat) * ROW + lane, WORD_BITS,
                    64'(fwd_if.data[lane]));
    end
    fwd_next_beat[tag]++;
    if (fwd_if.last != (fwd_next_beat[tag] == int'(rows_of(record.words + 1)))) begin
      $display("ERROR fwd last flag for tag %0d", tag);
      errors++;
    end
    if (fwd_if.last) begin
      value_t sum;
      record.result = fwd_value[tag];
      record.done_seen = 1'b1;
      record.done_cycle = cycle;
      sum = mmul_addsub(record.result, record.c_value, record.modulus,
                        (record.op == MUL_ABMC) ? 1 : 0);
      write_value(record.dst, record.words + 1, sum);
      regs.value[record.dst_reg]  = sum;
      regs.writer[record.dst_reg] = -1;
      regs.readers[record.c_reg]--;
      finish_if_complete(index);
    end
  endfunction

  // ===========================================================================
  // DRIVER
  // ===========================================================================
  // Commands change only at the falling edge, from one place, so that a command that follows
  // another at once is never overwritten by the clear of the one before.
  task automatic send(input mul_cmd_t command);
    if (clk) @(negedge clk);
    cmd_if.cmd   = command;
    cmd_if.valid = 1'b1;
    forever begin
      @(posedge clk);
      if (cmd_if.ready || abort_fired) break;
    end
    @(negedge clk);
    cmd_if.valid = 1'b0;
  endtask

  task automatic load_modulus(input int entry, input value_t modulus, input int words);
    ctx_addr_t n_addr = ctx_addr_t'(entry * (words + 1));
    ctx_addr_t np_addr = n_addr + ctx_addr_t'(words);
    mul_cmd_t  command = '0;
    write_value(n_addr, words, modulus);
    mem[np_addr] = word_t'(mmul_n_prime(modulus, WORD_BITS));
    command.op = MUL_LDMOD;
    command.src_a = n_addr;
    command.src_b = np_addr;
    command.mod_sel = entry[0];
    command.words = words_t'(words);
    command.tag = '0;
    quiet_window = 1'b0;
    ldmod_rel_expected = 1'b1;
    send(command);
    moduli[entry] = modulus;
    wait_idle();
    if (ldmod_rel_expected) begin
      $display("ERROR no rel for MUL_LDMOD");
      errors++;
      ldmod_rel_expected = 1'b0;
    end
  endtask

  task automatic wait_idle();
    int guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!idle && guard < 400000);
    if (!idle) begin
      $display("ERROR unit never went idle");
      errors++;
    end
  endtask

  // registers of s + 1 words after two modulus staging areas
  task automatic setup_registers(input int words, input bit two_moduli);
    int stride = words + 1;
    int first = 2 * stride;
    int count = (CTX_WORDS - first) / stride;
    if (count > MAX_REGS) count = MAX_REGS;
    regs.count = count;
    regs.reset_state();
    for (int index = 0; index < count; index++) begin
      int entry = two_moduli ? (index & 1) : 0;
      regs.addr[index] = ctx_addr_t'(first + index * stride);
      regs.modulus[index] = entry;
      regs.value[index] =
          mmul_new_operand(moduli[entry], (index < 14) ? index / 2 : 99, WORD_BITS, words);
      write_value(regs.addr[index], stride, regs.value[index]);
    end
  endtask

  function automatic int pick_register(input int entry, input bit want_pending, input int avoid);
    int candidates[$];
    for (int index = 0; index < regs.count; index++) begin
      if ((regs.modulus[index] != entry) || (index == avoid)) continue;
      if (want_pending) begin
        if ((regs.writer[index] >= 0) && (records[regs.writer[index]].op == MUL_AB))
          candidates.push_back(index);
      end else if (regs.writer[index] < 0) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[pick(candidates.size())];
  endfunction

  function automatic int pick_destination(input int entry);
    int candidates[$];
    for (int index = 0; index < regs.count; index++) begin
      if ((regs.modulus[index] == entry) && (regs.writer[index] < 0) && (regs.readers[index] == 0)) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[pick(candidates.size())];
  endfunction

  // issues one product; a source may be the pending result of an earlier MUL_AB
  task automatic issue_product(input mul_op_e op, input int entry, input int dep_pct,
                               input int forced_a = -1, input int forced_b = -1,
                               input int forced_dst = -1);
    product_record record = new();
    mul_cmd_t command = '0;
    int dst_reg;
    int a_reg;
    int b_reg;
    int c_reg = -1;
    int tag = -1;
    forever begin
      dst_reg = (forced_dst >= 0) ? forced_dst : pick_destination(entry);
      a_reg   = forced_a;
      b_reg   = forced_b;
      if (a_reg < 0 && pick(100) < dep_pct) a_reg = pick_register(entry, 1'b1, dst_reg);
      if (a_reg < 0) a_reg = pick_register(entry, 1'b0, -1);
      if (b_reg < 0) begin
        if (pick(100) < 20) b_reg = a_reg;
        else if (pick(100) < dep_pct) b_reg = pick_register(entry, 1'b1, dst_reg);
      end
      if (b_reg < 0) b_reg = pick_register(entry, 1'b0, -1);
      if (op != MUL_AB) c_reg = pick_register(entry, 1'b0, dst_reg);
      for (int unsigned index = 0; index < TAGS; index++) begin
        if (tag_owner[index] < 0) begin
          tag = int'(index);
          break;
        end
      end
      if ((dst_reg >= 0) && (regs.writer[dst_reg] < 0) && (regs.readers[dst_reg] == 0)
          && (a_reg >= 0) && (b_reg >= 0) && (tag >= 0) && ((op == MUL_AB) || (c_reg >= 0))
          && ((dst_reg != a_reg) || (regs.writer[a_reg] < 0)) && ((dst_reg != b_reg) || (regs.writer[b_reg] < 0))) begin
        break;
      end
      if (abort_fired) return;
      @(posedge clk);
    end

    record.op = op;
    record.words = size_words;
    record.modulus = moduli[entry];
    record.tag = tag_t'(tag);
    record.dst = regs.addr[dst_reg];
    record.src_c = (c_reg >= 0) ? regs.addr[c_reg] : '0;
    record.a_reg = a_reg;
    record.b_reg = b_reg;
    record.c_reg = c_reg;
    record.dst_reg = dst_reg;
    record.a_known = (regs.writer[a_reg] < 0);
    record.b_known = (regs.writer[b_reg] < 0);
    record.a_value = regs.value[a_reg];
    record.b_value = regs.value[b_reg];
    record.a_producer = regs.writer[a_reg];
    record.b_producer = regs.writer[b_reg];
    record.c_value = (c_reg >= 0) ? regs.value[c_reg] : 0;
    record.issue_cycle = cycle;
    records.push_back(record);
    tag_owner[tag] = records.size() - 1;
    fwd_next_beat[tag] = 0;
    fwd_value[tag] = '0;
    regs.readers[a_reg]++;
    regs.readers[b_reg]++;
    if (c_reg >= 0) regs.readers[c_reg]++;
    regs.writer[dst_reg] = records.size() - 1;

    command.op = op;
    command.dst = record.dst;
    command.src_a = regs.addr[a_reg];
    command.src_b = regs.addr[b_reg];
    command.src_c = record.src_c;
    command.mod_sel = entry[0];
    command.words = words_t'(size_words);
    command.tag = tag_t'(tag);
    send(command);
    record.issue_cycle = cycle;
  endtask

  task automatic wait_records();
    int guard = 0;
    bit pending;
    do begin
      pending = 1'b0;
      foreach (records[index]) begin
        if (!records[index].discarded && !(records[index].rel_seen && records[index].done_seen))
          pending = 1'b1;
      end
      if (pending) @(posedge clk);
      guard++;
    end while (pending && guard < 2000000);
    wait_idle();
  endtask

  // checks every finished record against the reference and clears the list
  task automatic check_records(input string name);
    int failures = 0;
    int checked = 0;
    string first_failure = "";
    foreach (records[index]) begin
      product_record record = records[index];
      int verdict;
      if (record.discarded) continue;
      if (!(record.rel_seen && record.done_seen)) begin
        failures++;
        if (first_failure == "") first_failure = $sformatf("tag %0d never completed", record.tag);
        continue;
      end
      if (!record.a_known) record.a_value = records[record.a_producer].result;
      if (!record.b_known) record.b_value = records[record.b_producer].result;
      verdict = mmul_check(record.a_value, record.b_value, record.modulus, record.result, WORD_BITS,
                           record.words);
      checked++;
      if (verdict != 0) begin
        failures++;
        if (first_failure == "") begin
          first_failure = $sformatf(
              "product %0d (%s, %0d words, a %s, b %s) %s",
              index,
              record.op.name(),
              record.words,
              record.a_known ? "ram" : "forwarded",
              record.b_known ? "ram" : "forwarded",
              (verdict == 1) ? "not congruent" : "not below 2N"
          );
        end
      end
    end
    if (errors != 0) begin
      failures += errors;
      if (first_failure == "") first_failure = $sformatf("%0d protocol errors", errors);
      errors = 0;
    end
    if ((failures == 0) && (checked == 0)) begin
      failures = 1;
      first_failure = "no product was checked";
    end
    if (failures == 0) $display("TEST %s PASS %0d products", name, checked);
    else $display("TEST %s FAIL %0d of %0d: %s", name, failures, checked, first_failure);
    $fflush();
    records.delete();
    for (int unsigned tag = 0; tag < TAGS; tag++) tag_owner[tag] = -1;
  endtask

  // ===========================================================================
  // TEST CASES
  // ===========================================================================
  function automatic value_t make_modulus(input int bits);
    return mmul_new_modulus(bits);
  endfunction

  task automatic run_batch(input string name, input int bits, input bit short_modulus,
                           input int count, input int dep_pct, input bit two_moduli);
    int words = (bits + WORD_BITS - 1) / WORD_BITS;
    mmul_reset_values();
    size_words = words;
    load_modulus(0, make_modulus(short_modulus ? bits - 1 : bits), words);
    if (two_moduli) load_modulus(1, make_modulus(bits - pick(3)), words);
    else moduli[1] = moduli[0];
    setup_registers(words, two_moduli);
    for (int index = 0; index < count; index++) begin
      int choice = pick(100);
      mul_op_e op = (choice < 70) ? MUL_AB : ((choice < 85) ? MUL_ABPC : MUL_ABMC);
      issue_product(op, two_moduli ? pick(2) : 0, dep_pct);
      if (pick(100) < 10) repeat (pick(20)) @(posedge clk);
    end
    wait_records();
    check_records(name);
  endtask

  task automatic restart_after(input bit use_reset, input string name, input int bits);
    int words = (bits + WORD_BITS - 1) / WORD_BITS;
    size_words = words;
    load_modulus(0, make_modulus(bits), words);
    setup_registers(words, 1'b0);
    for (int index = 0; index < 12; index++) issue_product(MUL_AB, 0, 40);
    repeat (20 + pick(200)) @(posedge clk);
    if (use_reset) begin
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
    end
    quiet_window = 1'b1;
    repeat (60) @(posedge clk);
    if (!idle) begin
      $display("ERROR unit busy after %s", use_reset ? "reset" : "abort");
      errors++;
    end
    quiet_window = 1'b0;
    if (quiet_violations != 0) begin
      $display("ERROR %0d writes or events after %s", quiet_violations,
               use_reset ? "reset" : "abort");
      errors += quiet_violations;
      quiet_violations = 0;
    end
    foreach (records[index]) records[index].discarded = 1'b1;
    records.delete();
    for (int unsigned tag = 0; tag < TAGS; tag++) tag_owner[tag] = -1;
    check_secrets({name, "-secrets"});
    // nothing from before survives, so the modulus is loaded again
    run_batch(name, bits, 1'b0, 30, 40, 1'b0);
  endtask

  // a modulus above half the cache fills both halves from word 0
  task automatic check_modulus_port(input string name);
    int mismatches = 0;
    int entries = (size_words > 32) ? 1 : 2;
    int slices = (size_words > 32) ? 8 : 4;
    for (int entry = 0; entry < entries; entry++) begin
      for (int slice = 0; slice < slices; slice++) begin
        @(negedge clk);
        modc_if.rd_valid = 1'b1;
        modc_if.mod_sel = entry[0];
        modc_if.slice = 4'(slice);
        @(negedge clk);
        modc_if.rd_valid = 1'b0;
        for (int unsigned lane = 0; lane < ROW; lane++) begin
          if ((slice * ROW + lane < size_words) && (modc_if.rd_data[lane] !== word_t'(mmul_word(
                  moduli[entry], slice * ROW + lane, WORD_BITS
              )))) begin
            mismatches++;
          end
        end
      end
    end
    if (mismatches == 0) $display("TEST %s PASS", name);
    else $display("TEST %s FAIL %0d words differ", name, mismatches);
  endtask

  task automatic run_clear(input string name);
    mul_cmd_t command = '0;
    int nonzero = 0;
    command.op = MUL_CLEAR;
    send(command);
    wait_idle();
    for (int entry = 0; entry < 2; entry++) begin
      for (int slice = 0; slice < 4; slice++) begin
        @(negedge clk);
        modc_if.rd_valid = 1'b1;
        modc_if.mod_sel = entry[0];
        modc_if.slice = 4'(slice);
        @(negedge clk);
        modc_if.rd_valid = 1'b0;
        for (int unsigned lane = 0; lane < ROW; lane++) if (modc_if.rd_data[lane] != '0) nonzero++;
      end
    end
    if (nonzero == 0) $display("TEST %s PASS", name);
    else $display("TEST %s FAIL %0d cache words survive", name, nonzero);
  endtask

  // ===========================================================================
  // SECRETS LEFT IN STORAGE
  // ===========================================================================
  localparam int unsigned WINDOW = LANES / 2 + 2;

  bit peek_request = 1'b0;
  int acc_nonzero[WINDOW];

  // accumulator RAM words and valid bits, counted at one edge on request
  for (genvar bank = 0; bank < WINDOW; bank++) begin : g_peek
    always @(posedge clk) begin
      if (peek_request) begin
        acc_nonzero[bank] = 0;
        for (int row = 0; row < $size(dut.u_acc.g_bank[bank].u_ram.g_model.storage); row++) begin
          if (dut.u_acc.g_bank[bank].u_ram.g_model.storage[row] != '0) acc_nonzero[bank]++;
          if (dut.u_acc.valid_q[bank][row]) acc_nonzero[bank]++;
        end
        if (dut.u_acc.g_bank[bank].u_ram.rd_data != '0) acc_nonzero[bank]++;
        if (dut.u_acc.bypass_data_q[bank] != '0) acc_nonzero[bank]++;
      end
    end
  end

  function automatic int nonzero_registers();
    int count = 0;
    for (int row = 0; row < $size(dut.u_store.u_b_rows.valid_q); row++) begin
      if (dut.u_store.u_a_rows.u_ram.g_model.storage[row] != '0) count++;
      if (dut.u_store.u_a_rows.valid_q[row]) count++;
      if (dut.u_store.u_b_rows.u_ram.g_model.storage[row] != '0) count++;
      if (dut.u_store.u_b_rows.valid_q[row]) count++;
    end
    for (int row = 0; row < $size(dut.u_store.g_result[0].u_rows.valid_q); row++) begin
      if (dut.u_store.g_result[0].u_rows.u_ram.g_model.storage[row] != '0) count++;
      if (dut.u_store.g_result[0].u_rows.valid_q[row]) count++;
      if (dut.u_store.g_result[1].u_rows.u_ram.g_model.storage[row] != '0) count++;
      if (dut.u_store.g_result[1].u_rows.valid_q[row]) count++;
    end
    if (dut.u_store.u_a_rows.u_ram.rd_data != '0) count++;
    if (dut.u_store.u_b_rows.u_ram.rd_data != '0) count++;
    if (dut.u_store.g_result[0].u_rows.u_ram.rd_data != '0) count++;
    if (dut.u_store.g_result[1].u_rows.u_ram.rd_data != '0) count++;
    foreach (dut.a_low[slot]) if (dut.a_low[slot] != '0) count++;
    if (dut.u_store.stream_data_q != '0) count++;
    if (dut.u_store.drain_hit_data_q != '0) count++;
    if ((dut.u_issue.issue_a_q != '0) || (dut.u_issue.issue_m_q != '0) || (dut.u_issue.select_n_row_q != '0))
      count++;
    for (int row = 0; row < $size(dut.cache_q); row++) if (dut.cache_q[row] != '0) count++;
    foreach (dut.slot_c[slot]) begin
      if (dut.slot_c[slot] != '0) count++;
      if (dut.slot_m[slot] != '0) count++;
      if (dut.slot_a[slot] != '0) count++;
      if (dut.slot_b0[slot] != '0) count++;
    end
    foreach (dut.win_sum[word])
    if ((dut.win_sum[word] != '0) || (dut.win_carry[word] != '0)) count++;
    if ((dut.n_prime_q[0] != '0) || (dut.n_prime_q[1] != '0)) count++;
    if (dut.modc.rd_data != '0) count++;
    return count;
  endfunction

  // after the scrub no RAM word, valid bit, output register or slot register holds a value
  task automatic check_secrets(input string name);
    int guard = 0;
    int acc_words = 0;
    int registers;
    int flops;
    while (dut.scrub_busy && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    // set and cleared at falling edges, so exactly one rising edge sees the request
    @(negedge clk);
    peek_request = 1'b1;
    peek_lanes = 1'b1;
    flops = nonzero_flops();
    registers = nonzero_registers() + flops;
    @(negedge clk);
    peek_request = 1'b0;
    peek_lanes   = 1'b0;
    foreach (acc_nonzero[bank]) acc_words += acc_nonzero[bank];
    foreach (lane_nonzero[lane]) begin
      if ((lane_nonzero[lane] != 0) && (flops == 0)) flops_first = "lane digit products";
      flops += lane_nonzero[lane];
      registers += lane_nonzero[lane];
    end
    if (dut.scrub_busy) $display("TEST %s FAIL scrub still running", name);
    else if ((acc_words == 0) && (registers == 0))
      $display("TEST %s PASS scrub done %0d cycles after the check began", name, guard);
    else
      $display(
          "TEST %s FAIL %0d accumulator words or valid bits and %0d registers hold data%s",
          name,
          acc_words,
          registers,
          (flops != 0) ? {", first ", flops_first} : ""
      );
    $fflush();
  endtask

  // ===========================================================================
  // ABORT IN EVERY SLOT STATE
  // ===========================================================================
  task automatic abort_in_state(input logic [2:0] state, input string name, input int bits,
                                input int dep_pct);
    int words = (bits + WORD_BITS - 1) / WORD_BITS;
    int attempt = 0;
    bit reached = 1'b0;
    int local_errors = 0;
    size_words = words;
    while (!reached && attempt < 4) begin
      attempt++;
      load_modulus(0, make_modulus(bits), words);
      setup_registers(words, 1'b0);
      abort_seen = '0;
      abort_all_busy = 1'b0;
      abort_fired = 1'b0;
      abort_state = state;
      abort_armed = 1'b1;
      for (int index = 0; index < 40 && !abort_fired; index++) begin
        issue_product(MUL_AB, 0, dep_pct);
      end
      while (!abort_fired && !idle) @(posedge clk);
      abort_armed = 1'b0;
      if (abort_fired) begin
        @(posedge clk);
        quiet_window = 1'b1;
        repeat (60) @(posedge clk);
        quiet_window = 1'b0;
        reached = (state == ALL_BUSY) ? abort_all_busy : abort_seen[state];
        if (!idle) begin
          $display("ERROR unit busy after abort");
          local_errors++;
        end
        if (quiet_violations != 0) begin
          $display("ERROR %0d writes or events after abort", quiet_violations);
          local_errors += quiet_violations;
          quiet_violations = 0;
        end
      end else begin
        wait_records();
      end
      foreach (records[index]) records[index].discarded = 1'b1;
      records.delete();
      for (int unsigned tag = 0; tag < TAGS; tag++) tag_owner[tag] = -1;
      abort_fired = 1'b0;
    end
    if (!reached)
      $display("TEST %s FAIL state never present at an abort in %0d tries", name, attempt);
    else if (local_errors != 0) $display("TEST %s FAIL %0d errors", name, local_errors);
    else $display("TEST %s PASS after %0d tries", name, attempt);
    $fflush();
    check_secrets($sformatf("%s-secrets", name));
  endtask

  // ===========================================================================
  // ACCUMULATOR BYPASS
  // ===========================================================================
  int bypass_count = 0;
  bit bypass_watch = 1'b0;

  always @(posedge clk) if (bypass_watch && dut.acc_bypass) bypass_count++;

  // consecutive beats of one iteration share window words, so the read follows the write at once
  task automatic check_bypass(input string name, input int bits);
    int words = (bits + WORD_BITS - 1) / WORD_BITS;
    size_words = words;
    load_modulus(0, make_modulus(bits), words);
    setup_registers(words, 1'b0);
    bypass_count = 0;
    bypass_watch = 1'b1;
    issue_product(MUL_AB, 0, 0);
    wait_records();
    bypass_watch = 1'b0;
    if (bypass_count == 0) $display("TEST %s-taken FAIL the bypass was never taken", name);
    else $display("TEST %s-taken PASS %0d bank reads bypassed", name, bypass_count);
    check_records(name);
  endtask

  // ===========================================================================
  // FIGURES
  // ===========================================================================
  int     stream_idle;
  bit     stream_open = 1'b0;
  longint first_beat_cycle;
  longint last_beat_cycle;
  int     beats_seen;

  // idle lane cycles are counted between beats of the measured stream, once the first quarter is in
  always @(posedge clk) begin
    if (stream_open && dut.issue_info.valid) begin
      if (beats_seen > 0) stream_idle += int'(cycle - last_beat_cycle - 1);
      else first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      beats_seen++;
    end
  end

  function automatic void report_figure(input string name, input real measured, input real target,
                                        input string unit_name);
    if (measured <= target)
      $display("TEST %s PASS measured %0.2f %s, target %0.2f", name, measured, unit_name, target);
    else
      $display("TEST %s FAIL measured %0.2f %s, target %0.2f", name, measured, unit_name, target);
  endfunction

  // independent products back to back: write-back interval and idle lane cycles in steady state
  task automatic measure_stream(input int bits, input int count, input string ii_name,
                                input real ii_target, input bit report_idle);
    int  words = (bits + WORD_BITS - 1) / WORD_BITS;
    int  warm = count / 4;
    real interval;
    rd_stall_pct = 0;
    wr_stall_pct = 0;
    fwd_stall_pct = 0;
    size_words = words;
    load_modulus(0, make_modulus(bits), words);
    setup_registers(words, 1'b0);
    for (int index = 0; index < count; index++) begin
      if (index == warm) begin
        beats_seen  = 0;
        stream_idle = 0;
        stream_open = 1'b1;
      end
      issue_product(MUL_AB, 0, 0);
    end
    stream_open = 1'b0;
    wait_records();
    // lane beats in the steady part of the stream, scaled to the beats of one product
    interval = real'(last_beat_cycle - first_beat_cycle + 1) / real'(beats_seen)
        * real'(2 * words * words / LANES);
    check_records($sformatf("mmul-stream-%0d", bits));
    report_figure(ii_name, interval, ii_target, "cycles of lane work per product");
    if (report_idle) begin
      report_figure("mmul-figure-idle-lanes-1024", real'(stream_idle) / real'(beats_seen) * 64.0,
                    1.0, "idle lane cycles per product");
    end
  endtask

  // a chain of dependent squarings: period between the first beats of consecutive products
  longint chain_first            [$];
  longint chain_last             [$];
  bit     chain_watch = 1'b0;

  // iteration starts of a lone product give the quotient loop
  longint iteration_starts       [$];
  bit     iteration_watch = 1'b0;

  always @(posedge clk) begin
    if (iteration_watch && dut.issue_info.valid && dut.issue_info.first)
      iteration_starts.push_back(cycle);
  end

  always @(posedge clk) begin
    if (chain_watch && dut.issue_info.valid) begin
      if (dut.issue_info.first && dut.issue_info.iter == 0) chain_first.push_back(cycle);
      if (dut.issue_info.last && dut.issue_info.last_iter) chain_last.push_back(cycle);
    end
  end

  task automatic measure_chain(input int bits, input int count, input bit report = 1'b1);
    int words = (bits + WORD_BITS - 1) / WORD_BITS;
    int previous = -1;
    longint accept_cycle;
    size_words = words;
    load_modulus(0, make_modulus(bits), words);
    setup_registers(words, 1'b0);
    chain_first.delete();
    chain_last.delete();

    // a lone product: accept to write-back
    accept_cycle = cycle;
    iteration_starts.delete();
    iteration_watch = 1'b1;
    issue_product(MUL_AB, 0, 0, 7, (regs.count > 15) ? 15 : regs.count - 1, 2);
    wait_records();
    iteration_watch = 1'b0;
    if (!report) begin
    end else if (iteration_starts.size() == words) begin
      longint loop = 0;
      for (int index = 1; index < words; index++) begin
        if (iteration_starts[index] - iteration_starts[index-1] > loop) begin
          loop = iteration_starts[index] - iteration_starts[index-1];
        end
      end
      report_figure($sformatf("mmul-figure-quotient-loop-%0d", bits), real'(loop), 7.0,
                    "cycles between iterations of one product");
    end else begin
      $display("TEST mmul-figure-quotient-loop-%0d FAIL saw %0d iteration starts for %0d words",
               bits, iteration_starts.size(), words);
    end
    if (report && (bits == 256)) begin
      report_figure("mmul-figure-latency-256-alone",
                    real'(records[0].done_cycle - records[0].issue_cycle), 36.0,
                    "cycles accept to write-back");
    end
    check_records($sformatf("mmul-single-%0d", bits));

    reset_distances();
    chain_watch = 1'b1;
    for (int index = 0; index < count; index++) begin
      int dst = 3 + (index % 4);
      int source = (index == 0) ? 7 : 3 + ((index - 1) % 4);
      issue_product(MUL_AB, 0, 0, source, source, dst);
    end
    wait_records();
    chain_watch = 1'b0;
    check_records($sformatf("mmul-chain-%0d", bits));
    if (!report) begin
    end else if (chain_first.size() == count && chain_last.size() == count) begin
      real period = real'(chain_first[count-1] - chain_first[1]) / real'(count - 2);
      real gap = 0.0;
      for (int index = 1; index < count; index++)
      gap += real'(chain_first[index] - chain_last[index-1]);
      gap = gap / real'(count - 1);
      if (bits == 256)
        report_figure("mmul-figure-latency-256-chain", period, 36.0,
                      "cycles per dependent product");
      else if (bits == 1024)
        report_figure("mmul-figure-dependent-start-1024", gap, 6.0,
                      "cycles last beat to dependent beat");
    end else begin
      $display("TEST mmul-figure-chain-%0d FAIL beat monitor saw %0d starts", bits,
               chain_first.size());
    end
  endtask

  `include "tb_mmul_bound.svh"
  `include "tb_mmul_stream.svh"

  // two dependent chains on two moduli, their products issued alternately as RSA CRT does
  longint pair_first        [2][$];
  bit     pair_watch = 1'b0;

  always @(posedge clk) begin
    if (pair_watch && dut.issue_info.valid && dut.issue_info.first && dut.issue_info.iter == 0)
      pair_first[dut.issue_info.mod_entry].push_back(cycle);
  end

  // With stated_distance set, the period and the largest start distance D are compared with the
  // multiplier note's figures, and the chains must begin with last beats two cycles apart.
  task automatic measure_pair_chain(input int bits, input int count, input real limit,
                                    input int stated_distance = 0, input int delay = 0);
    int words = (bits + WORD_BITS - 1) / WORD_BITS;
    real period[2];
    rd_stall_pct  = 0;
    wr_stall_pct  = 0;
    fwd_stall_pct = 0;
    mmul_reset_values();
    size_words = words;
    load_modulus(0, make_modulus(bits), words);
    load_modulus(1, make_modulus(bits), words);
    setup_registers(words, 1'b1);
    pair_first[0].delete();
    pair_first[1].delete();

    pair_watch = 1'b1;
    reset_distances();
    distance_watch = 1'b1;
    for (int index = 0; index < count; index++) begin
      for (int entry = 0; entry < 2; entry++) begin
        int source = entry + 2 * (index % 4);
        int dst = entry + 2 * ((index + 1) % 4);
        issue_product(MUL_AB, entry, 0, source, source, dst);
        if ((index == 0) && (entry == 0)) repeat (delay) @(posedge clk);
      end
    end
    wait_records();
    pair_watch = 1'b0;
    distance_watch = 1'b0;
    check_records($sformatf("mmul-pair-chain-%0d", bits));

    for (int entry = 0; entry < 2; entry++) begin
      if (pair_first[entry].size() != count) begin
        $display("TEST mmul-figure-pair-chain-%0d FAIL beat monitor saw %0d starts on modulus %0d",
                 bits, pair_first[entry].size(), entry);
        errors++;
        return;
      end
      period[entry] = real'(pair_first[entry][count-1] - pair_first[entry][2]) / real'(count - 3);
    end
    if (stated_distance == 0) begin
      report_figure($sformatf("mmul-figure-pair-chain-%0d", bits),
                    (period[0] > period[1]) ? period[0] : period[1], limit,
                    "cycles per product of each of two interleaved chains");
      return;
    end
    report_stated($sformatf("mmul-figure-pair-chain-%0d", bits),
                  (period[0] > period[1]) ? period[0] : period[1], limit,
                  "cycles per product of each of two interleaved chains");
    if (offset_first != 2)
      $display(
          "TEST mmul-figure-start-distance-%0d-pair FAIL first last beats %0d cycles apart",
          bits,
          offset_first
      );
    else if ((distance_count[0] != count - 1) || (distance_count[1] != count - 1))
      $display(
          "TEST mmul-figure-start-distance-%0d-pair FAIL saw %0d and %0d dependent starts",
          bits,
          distance_count[0],
          distance_count[1]
      );
    else
      report_stated($sformatf("mmul-figure-start-distance-%0d-pair", bits),
                    real'((distance_max[0] > distance_max[1]) ? distance_max[0] : distance_max[1]),
                    real'(stated_distance),
                    "cycles from last-iteration beat 0 to dependent beat 0");
  endtask

  // ===========================================================================
  // SEQUENCE
  // ===========================================================================
  // Each task call is inlined, so repeated steps run from tables through one call
  typedef struct {
    string       name;
    int          bits;
    bit          short_modulus;
    int          count;
    int          dep_pct;
    bit          two_moduli;
    int unsigned rd_stall_pct;
    int unsigned wr_stall_pct;
    int unsigned fwd_stall_pct;
  } batch_step_t;

  typedef struct {
    logic [2:0]  state;
    string       name;
    int          bits;
    int          dep_pct;
    int unsigned wr_stall_pct;
  } abort_step_t;

  typedef struct {
    int  bits;
    int  count;
    real limit;
    int  stated_distance;
  } pair_chain_step_t;

  int sizes[$];
  batch_step_t batch_steps[$];
  abort_step_t abort_steps[$];
  pair_chain_step_t pair_chain_steps[$];
  int chain_sizes[$];
  int chain_counts[$];
  string restart_names[$];
  int restart_sizes[$];

  initial begin
    rst_n = 1'b0;
    abort = 1'b0;
    cmd_if.valid = 1'b0;
    cmd_if.cmd = '0;
    modc_if.rd_valid = 1'b0;
    modc_if.mod_sel = 1'b0;
    modc_if.slice = '0;
    for (int unsigned tag = 0; tag < TAGS; tag++) tag_owner[tag] = -1;
    mmul_seed(SEED);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // A build with MMUL_BOUND runs the output bound cases alone. Each build compiles only its
    // own sequence, because Verilator inlines every task call and the unused sequence would
    // add its C++ to the build for nothing.
`ifdef MMUL_BOUND
    if (!$test$plusargs("bound")) $fatal(1, "this build runs the bound cases only, with +bound");
    rd_stall_pct  = 5;
    wr_stall_pct  = 20;
    fwd_stall_pct = 25;
    bound_small_products();
    bound_full_size();
    $display("run length %0d cycles", cycle);
`else
    if ($test$plusargs("bound")) $fatal(1, "+bound needs the build with MMUL_BOUND");

    if (WORD_BITS == 64) sizes = '{256, 384, 521, 1024, 2048, 3072, 4096};
    else sizes = '{256, 384, 521, 1024};

    // Every size with full and short moduli, two moduli, then heavy stalls
    foreach (sizes[index]) begin
      int bits;
      int words;
      int count;
      bits  = sizes[index];
      words = (bits + WORD_BITS - 1) / WORD_BITS;
      count = (words <= 9) ? 80 : ((words <= 16) ? 30 : ((words <= 32) ? 10 : 5));
      if (WORD_BITS == 16) count = (words <= 24) ? 24 : 8;
      batch_steps.push_back('{$sformatf("mmul-%0d-full", bits), bits, 0, count, 30, 0, 5, 20, 25});
      batch_steps.push_back('{$sformatf("mmul-%0d-short", bits), bits, 1, count, 30, 0, 5, 20, 25});
    end
    batch_steps.push_back('{"mmul-two-moduli", (WORD_BITS == 64) ? 1024 : 256, 0, 30, 30, 1,
                            5, 20, 25});
    batch_steps.push_back('{"mmul-stall-384", 384, 0, 40, 40, 0, 25, 50, 50});
    if (WORD_BITS == 64) batch_steps.push_back('{"mmul-stall-2048", 2048, 0, 8, 40, 0, 25, 50, 50});
    else batch_steps.push_back('{"mmul-stall-1024", 1024, 0, 8, 40, 0, 25, 50, 50});

    foreach (batch_steps[index]) begin
      rd_stall_pct  = batch_steps[index].rd_stall_pct;
      wr_stall_pct  = batch_steps[index].wr_stall_pct;
      fwd_stall_pct = batch_steps[index].fwd_stall_pct;
      if (batch_steps[index].two_moduli) check_modulus_port("mmul-modc-read");
      run_batch(batch_steps[index].name, batch_steps[index].bits,
                batch_steps[index].short_modulus, batch_steps[index].count,
                batch_steps[index].dep_pct, batch_steps[index].two_moduli);
      if (batch_steps[index].two_moduli) check_modulus_port("mmul-modc-two-entries");
    end
    rd_stall_pct  = 5;
    wr_stall_pct  = 20;
    fwd_stall_pct = 25;

    restart_names = '{"mmul-after-abort", "mmul-after-reset"};
    restart_sizes = '{521, 256};
    foreach (restart_names[index]) begin
      restart_after(index != 0, restart_names[index], restart_sizes[index]);
    end
    run_clear("mmul-clear");
    check_secrets("mmul-secrets-after-clear");

    check_bypass("mmul-acc-bypass", (WORD_BITS == 64) ? 512 : 256);

    abort_steps = '{
        '{STATE_LOAD, "mmul-abort-load", 384, 40, 60},
        '{STATE_RUN, "mmul-abort-run", 384, 40, 60},
        '{STATE_FINISH, "mmul-abort-finish", 384, 40, 60},
        '{STATE_DONE, "mmul-abort-done", 384, 40, 90},
        '{ALL_BUSY, "mmul-abort-all-busy", 256, 0, 90},
        '{STATE_HOLD, "mmul-abort-hold", 256, 90, 0}
    };
    foreach (abort_steps[index]) begin
      wr_stall_pct = abort_steps[index].wr_stall_pct;
      abort_in_state(abort_steps[index].state, abort_steps[index].name, abort_steps[index].bits,
                     abort_steps[index].dep_pct);
    end
    for (int offset = 0; offset <= 12; offset++) begin
      abort_in_stream((WORD_BITS == 64) ? 1024 : 256, offset);
    end
    wr_stall_pct = 20;
    run_batch("mmul-after-aborts", 384, 1'b0, 30, 40, 1'b0);
    run_clear("mmul-clear-after-batch");
    check_secrets("mmul-secrets-after-done");

    if (WORD_BITS == 64) begin
      for (int wide = 0; wide < 2; wide++) begin
        measure_stream((wide != 0) ? 1024 : 256, (wide != 0) ? 60 : 120,
                       $sformatf("mmul-figure-interval-%0d", (wide != 0) ? 1024 : 256),
                       (wide != 0) ? 64.0 : 4.0, wide != 0);
      end
      chain_sizes  = '{256, 1024};
      chain_counts = '{12, 6};
    end else begin
      chain_sizes  = '{256, 1024};
      chain_counts = '{12, 4};
    end
    foreach (chain_sizes[index]) begin
      measure_chain(chain_sizes[index], chain_counts[index], WORD_BITS == 64);
    end
    if (WORD_BITS == 64) begin
      chain_beside_product(256);
      measure_lone_chain(2048, 5, 260.0);
      pair_chain_steps = '{'{1024, 12, 128.0, 0}, '{384, 12, 44.0, 16}, '{256, 12, 30.0, 15}};
      foreach (pair_chain_steps[index]) begin
        measure_pair_chain(pair_chain_steps[index].bits, pair_chain_steps[index].count,
                           pair_chain_steps[index].limit, pair_chain_steps[index].stated_distance);
      end
    end
    bound_full_size();
    $display("run length %0d cycles", cycle);
`endif
    $finish;
  end

endmodule
