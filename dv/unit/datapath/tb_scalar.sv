// Unit bench of msl_scalar on the real operand RAM, with a digit consumer
module tb_scalar;
  import msl_pkg::*;

`ifdef TB_WORD_BITS
  localparam int unsigned WORD_BITS = `TB_WORD_BITS;
`else
  localparam int unsigned WORD_BITS = 64;
`endif
  localparam int unsigned LANES = CTX_BANKS;
  localparam int unsigned BIG_BITS = 2176;

  typedef logic [BIG_BITS-1:0] big_t;
  typedef logic [LANES-1:0][WORD_BITS-1:0] slice_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic abort = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // CYCLE WATCHDOG
  // A hang anywhere in the bench ends the run with a failing verdict.
  longint unsigned watchdog_limit = 20_000_000;

  initial void'($value$plusargs("watchdog=%d", watchdog_limit));

  always @(posedge clk) begin
    if (cycle == watchdog_limit) begin
      $display("TEST scalar_watchdog FAIL no end after %0d cycles", watchdog_limit);
      $finish;
    end
  end

  msl_unit_if #(.cmd_t(sc_cmd_t)) sc_cmd ();
  msl_ram_port_if #(.WORD_BITS(WORD_BITS)) mul_port ();
  msl_ram_port_if #(.WORD_BITS(WORD_BITS)) as_port ();
  msl_ram_port_if #(.WORD_BITS(WORD_BITS)) sc_port ();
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

  msl_scalar #(
      .WORD_BITS(WORD_BITS)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .abort(abort),
      .cmd  (sc_cmd.unit),
      .ram  (sc_port.client),
      .digit(digit.scalar),
      .idle (idle)
  );

  // BUSY PORT
  // The add/subtract port, which ranks above the scalar unit's, takes every bank for a number
  // of cycles, reading or writing zeros at one row, while the case runs on.
  longint unsigned busy_end;

  task automatic hold_port(input logic write, input int unsigned addr, input int unsigned cycles);
    @(negedge clk);
    if (write) begin
      as_port.wr_req  = 1'b1;
      as_port.wr_addr = ctx_addr_t'(addr);
      as_port.wr_mask = '1;
    end else begin
      as_port.rd_req  = 1'b1;
      as_port.rd_addr = ctx_addr_t'(addr);
      as_port.rd_mask = '1;
    end
    repeat (cycles) @(negedge clk);
    as_port.rd_req = 1'b0;
    as_port.wr_req = 1'b0;
    busy_end = cycle;
  endtask

  // TOKEN CONSUMER
  // Tokens are taken on a random pattern so that held tokens are seen too
  typedef struct packed {
    logic negative;
    logic [3:0] magnitude;
    logic bit_value;
  } token_t;

  token_t expected_tokens[$];
  int token_errors;
  int tokens_taken;
  int rel_total;
  int wb_total;
  longint unsigned accept_cycle;
  longint unsigned wb_cycle;
  logic consumer_ready;
  bit consumer_held;  // a token stays at the port

  assign digit.ready = consumer_ready;

  always @(negedge clk) consumer_ready <= !consumer_held && ($urandom_range(0, 3) != 0);

  always @(posedge clk) begin
    if (rst_n && !abort) begin
      if (digit.valid && digit.ready) begin
        token_t got;
        got.negative  = digit.digit.negative;
        got.magnitude = digit.digit.magnitude;
        got.bit_value = digit.bit_value;
        tokens_taken++;
        if (expected_tokens.size() == 0) begin
          token_errors++;
        end else begin
          token_t want;
          want = expected_tokens.pop_front();
          if (got != want) begin
            token_errors++;
            if (token_errors < 5) $display("token %0d: %b, expected %b", tokens_taken, got, want);
          end
        end
      end
      if (sc_cmd.rel_valid) rel_total++;
      if (sc_cmd.wb_valid) begin
        wb_total++;
        wb_cycle = cycle;
      end
      if (sc_cmd.valid && sc_cmd.ready) accept_cycle = cycle;
    end
  end

  // RAM ACCESS THROUGH THE TOP PRIORITY PORT
  task automatic ram_write(input int unsigned addr, input int unsigned words, input big_t value);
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
  endtask

  task automatic ram_read(input int unsigned addr, output logic [WORD_BITS-1:0] value);
    @(negedge clk);
    mul_port.rd_req  = 1'b1;
    mul_port.rd_addr = ctx_addr_t'(addr);
    mul_port.rd_mask = LANES'(1);
    @(negedge clk);
    mul_port.rd_req = 1'b0;
    @(negedge clk);
    value = mul_port.rd_data[0];
  endtask

  task automatic issue(input sc_cmd_t c);
    logic taken;
    @(negedge clk);
    sc_cmd.cmd   = c;
    sc_cmd.valid = 1'b1;
    // Ready does not depend on valid, so its mid-cycle value decides the next edge
    do begin
      taken = sc_cmd.ready;
      @(negedge clk);
    end while (!taken);
    sc_cmd.valid = 1'b0;
  endtask

  string failure;

  function automatic void fail(input string reason);
    if (failure == "") failure = reason;
  endfunction

  task automatic wait_idle();
    int guard = 0;
    int stable = 0;
    while (stable < 4) begin
      @(posedge clk);
      if (idle && expected_tokens.size() == 0) stable++;
      else stable = 0;
      if (++guard > 100000) begin
        fail($sformatf(
             "time-out waiting for idle: state %0d, digit stage %0d, token %0d, %0d tokens due, %0d taken, %0d errors",
             u_dut.state,
             u_dut.d1_valid,
             u_dut.tok_valid,
             expected_tokens.size(),
             tokens_taken,
             token_errors
             ));
        return;
      end
    end
  endtask

  // RESIDUE
  // Nothing of the scalar, the blinding word, the modulus or a digit stays in
  // the unit after a clear or an abort.
  task automatic check_residue();
    logic parts_left;
    @(negedge clk);
    parts_left = 1'b0;
    foreach (u_dut.s1_part[j]) parts_left |= (u_dut.s1_part[j] != '0);
    if (u_dut.sreg != '0 || u_dut.mbuf != '0 || u_dut.rword != '0)
      fail("scalar registers hold data");
    if (u_dut.m_prev != '0 || u_dut.s0_shifted != '0 || u_dut.s0_rdigit != '0 || parts_left ||
        u_dut.s2_prod != '0 || u_dut.s3_sum != '0 || u_dut.s3_high != '0 ||
        u_dut.carry_low != '0 || u_dut.carry_high != '0)
      fail("multiply pipeline holds data");
    if (u_dut.word_acc != '0 || u_dut.word_addend != '0 || u_dut.word_bits != '0)
      fail("word operation registers hold data");
    if (u_dut.d1_word != '0 || u_dut.d1_below || digit.valid || digit.digit != '0 ||
        digit.bit_value)
      fail("a digit is left");
  endtask

  initial begin
    string path;
    string keyword;
    string case_name;
    string measure_name;
    int fd;
    int code;
    int cmds;
    int aborted;
    int measure;
    int cases_run;
    int unsigned f[8];
    big_t value;
    sc_cmd_t c;

    mul_port.rd_req = 1'b0;
    mul_port.rd_addr = '0;
    mul_port.rd_mask = '0;
    mul_port.wr_req = 1'b0;
    mul_port.wr_addr = '0;
    mul_port.wr_mask = '0;
    mul_port.wr_data = '0;
    as_port.rd_req = 1'b0;
    as_port.rd_addr = '0;
    as_port.rd_mask = '0;
    as_port.wr_req = 1'b0;
    as_port.wr_addr = '0;
    as_port.wr_mask = '0;
    as_port.wr_data = '0;
    sc_cmd.valid = 1'b0;
    sc_cmd.cmd = '0;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("TEST scalar_setup FAIL no +cases file given");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST scalar_setup FAIL cannot open %s", path);
      $finish;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    forever begin
      code = $fscanf(fd, "%s", keyword);
      if (code != 1 || keyword == "DONE") break;
      if (keyword != "CASE") begin
        $display("TEST scalar_parse FAIL unexpected line start %s", keyword);
        break;
      end
      code = $fscanf(fd, "%s", case_name);
      failure = "";
      cmds = 0;
      aborted = 0;
      measure = 0;
      rel_total = 0;
      wb_total = 0;
      token_errors = 0;
      busy_end = 0;
      forever begin
        code = $fscanf(fd, "%s", keyword);
        if (code != 1) begin
          fail("unexpected end of the case file");
          break;
        end
        if (keyword == "END") break;
        case (keyword)
          "MEM": begin
            code = $fscanf(fd, "%d %d %h", f[0], f[1], value);
            ram_write(f[0], f[1], value);
          end
          "CMD": begin
            code = $fscanf(fd, "%d %d %d %d %d %d %d %d", f[0], f[1], f[2], f[3], f[4], f[5], f[6],
                           f[7]);
            c.op = sc_op_e'(f[0]);
            c.src_k = ctx_addr_t'(f[1]);
            c.src_r = ctx_addr_t'(f[2]);
            c.src_m = ctx_addr_t'(f[3]);
            c.reg_sel = 1'(f[4]);
            c.words = words_t'(f[5]);
            c.imm = 10'(f[6]);
            c.tag = tag_t'(f[7]);
            issue(c);
            cmds++;
          end
          "READ": begin
            logic [WORD_BITS-1:0] got;
            code = $fscanf(fd, "%d %h", f[0], value);
            ram_read(f[0], got);
            if (got != value[WORD_BITS-1:0])
              fail($sformatf("word %0d is %h, expected %h", f[0], got, value[WORD_BITS-1:0]));
          end
          "TOKEN": begin
            token_t t;
            code = $fscanf(fd, "%d %d %d", f[0], f[1], f[2]);
            t.negative = 1'(f[0]);
            t.magnitude = 4'(f[1]);
            t.bit_value = 1'(f[2]);
            expected_tokens.push_back(t);
          end
          "BUSY": begin
            string kind;
            code = $fscanf(fd, "%s %d %d", kind, f[0], f[1]);
            busy_end = '1;
            fork
              hold_port(kind == "wr", f[0], f[1]);
            join_none
          end
          "WAIT": begin
            wait_idle();
            if (busy_end != 0 && wb_cycle <= busy_end)
              fail($sformatf(
                   "write-back at cycle %0d, the busy port freed at %0d", wb_cycle, busy_end));
            if (measure != 0) begin
              $display("MEASURE %s %s_latency_cycles %0d", case_name, measure_name,
                       wb_cycle - accept_cycle);
              measure = 0;
            end
          end
          "MEASURE": begin
            code = $fscanf(fd, "%s", measure_name);
            measure = 1;
          end
          "HOLD": begin
            code = $fscanf(fd, "%d", f[0]);
            consumer_held = (f[0] != 0);
          end
          "SETTLE": begin
            code = $fscanf(fd, "%d", f[0]);
            repeat (f[0]) @(posedge clk);
          end
          "RESIDUE": begin
            check_residue();
          end
          "ABORT": begin
            code = $fscanf(fd, "%d", f[0]);
            repeat (f[0]) @(posedge clk);
            @(negedge clk);
            abort = 1'b1;
            @(negedge clk);
            abort = 1'b0;
            aborted++;
          end
          default: fail($sformatf("unknown keyword %s", keyword));
        endcase
      end
      if (token_errors != 0) fail($sformatf("%0d tokens differ", token_errors));
      if (expected_tokens.size() != 0)
        fail($sformatf("%0d tokens missing", expected_tokens.size()));
      if (wb_total != cmds - aborted)
        fail($sformatf("%0d write-back events for %0d commands", wb_total, cmds));
      if (rel_total < cmds - aborted || rel_total > cmds)
        fail($sformatf("%0d release events for %0d commands", rel_total, cmds));
      expected_tokens.delete();
      cases_run++;
      if (failure == "") $display("TEST scalar_%s PASS", case_name);
      else $display("TEST scalar_%s FAIL %s", case_name, failure);
    end
    $display("scalar bench: %0d cases", cases_run);
    $finish;
  end

endmodule
