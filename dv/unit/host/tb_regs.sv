module tb_regs;
  import msl_pkg::*;

  localparam logic [31:0] BLOCK_ID_VALUE = 32'h4D53_4C01;
  localparam logic [31:0] BIND_RESET = 32'h0004_0100;
  localparam int unsigned NUM_UNITS = 4;

  // QUEUE BLOCK OFFSETS
  localparam int unsigned SQ_BASE_LO = 'h00;
  localparam int unsigned SQ_BASE_HI = 'h04;
  localparam int unsigned CQ_BASE_LO = 'h08;
  localparam int unsigned CQ_BASE_HI = 'h0C;
  localparam int unsigned CONFIG = 'h10;
  localparam int unsigned SQ_TAIL = 'h14;
  localparam int unsigned CQ_HEAD = 'h18;
  localparam int unsigned STATUS = 'h1C;

  // PF AND GLOBAL OFFSETS
  localparam int unsigned QUEUE_BIND = 'h800;
  localparam int unsigned FUNC_CAP = 'h900;
  localparam int unsigned KEY_CMD = 'hA00;
  localparam int unsigned KEY_BUSY = 'hA04;
  localparam int unsigned SLOT_STATUS = 'hA80;
  localparam int unsigned BLOCK_ID = 'hF00;
  localparam int unsigned BLOCK_STATUS = 'hF04;

  // STATUS FIELDS
  localparam int unsigned ST_IDLE = 16;
  localparam int unsigned ST_ERROR = 17;
  localparam int unsigned ST_CFG_IGNORED = 18;
  localparam int unsigned ST_DOORBELL_ERROR = 19;
  localparam int unsigned ST_CPL_ERROR = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // REGISTER PORT
  logic                           s_axil_awvalid = 1'b0;
  logic                           s_axil_awready;
  logic      [AXIL_ADDR_BITS-1:0] s_axil_awaddr = '0;
  logic      [               2:0] s_axil_awprot = '0;
  logic                           s_axil_wvalid = 1'b0;
  logic                           s_axil_wready;
  logic      [AXIL_DATA_BITS-1:0] s_axil_wdata = '0;
  logic      [               3:0] s_axil_wstrb = '0;
  logic                           s_axil_bvalid;
  logic                           s_axil_bready = 1'b0;
  logic      [               1:0] s_axil_bresp;
  logic                           s_axil_arvalid = 1'b0;
  logic                           s_axil_arready;
  logic      [AXIL_ADDR_BITS-1:0] s_axil_araddr = '0;
  logic      [               2:0] s_axil_arprot = '0;
  logic                           s_axil_rvalid;
  logic                           s_axil_rready = 1'b0;
  logic      [AXIL_DATA_BITS-1:0] s_axil_rdata;
  logic      [               1:0] s_axil_rresp;

  // ENDPOINT AND KEY STORE
  logic      [     NUM_FUNCS-1:0] flr_req = '0;
  logic      [     NUM_FUNCS-1:0] flr_done;
  logic      [     NUM_FUNCS-1:0] func_enable = '1;
  logic                           tamper = 1'b0;
  logic                           scrub_done = 1'b0;
  logic                           key_cmd_valid;
  logic                           key_cmd_all;
  slot_t                          key_cmd_slot;
  logic                           key_busy = 1'b0;
  logic      [     NUM_SLOTS-1:0] slot_valid = '0;
  logic      [     NUM_SLOTS-1:0] slot_loading = '0;
  key_type_t                      slot_type             [NUM_SLOTS];
  logic      [              15:0] slot_gen              [NUM_SLOTS];

  msl_qcfg_if qcfg ();
  msl_fnrst_if fnrst_qm ();
  msl_fnrst_if fnrst_dma ();
  msl_fnrst_if fnrst_dispatch ();
  msl_fnrst_if fnrst_key ();

  msl_regs dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .flr_req       (flr_req),
      .flr_done      (flr_done),
      .func_enable   (func_enable),
      .tamper        (tamper),
      .scrub_done    (scrub_done),
      .qcfg          (qcfg),
      .fnrst_qm      (fnrst_qm),
      .fnrst_dma     (fnrst_dma),
      .fnrst_dispatch(fnrst_dispatch),
      .fnrst_key     (fnrst_key),
      .key_cmd_valid (key_cmd_valid),
      .key_cmd_all   (key_cmd_all),
      .key_cmd_slot  (key_cmd_slot),
      .key_busy      (key_busy),
      .slot_valid    (slot_valid),
      .slot_loading  (slot_loading),
      .slot_type     (slot_type),
      .slot_gen      (slot_gen)
  );

  // QUEUE MANAGER MODEL
  logic [NUM_QUEUES-1:0] qm_idle = '1;
  logic [NUM_QUEUES-1:0] qm_error = '0;
  logic [NUM_QUEUES-1:0] qm_cpl_error = '0;

  assign qcfg.idle      = qm_idle;
  assign qcfg.error     = qm_error;
  assign qcfg.cpl_error = qm_cpl_error;
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_qm
    assign qcfg.sq_head[q] = ring_idx_t'(q * 3);
    assign qcfg.dropped[q] = 8'(q + 1);
  end

  // RESET BUS UNITS
  logic [NUM_UNITS-1:0] unit_valid;
  logic [NUM_UNITS-1:0] unit_ack = '0;
  logic [NUM_FUNCS-1:0] unit_funcs   [NUM_UNITS];
  logic [NUM_FUNCS-1:0] unit_flr     [NUM_UNITS];
  logic [NUM_UNITS-1:0] unit_all;
  int                   ack_delay    [NUM_UNITS] = '{2, 5, 9, 3};

  assign unit_valid = {fnrst_key.valid, fnrst_dispatch.valid, fnrst_dma.valid, fnrst_qm.valid};
  assign unit_funcs[0] = fnrst_qm.funcs;
  assign unit_funcs[1] = fnrst_dma.funcs;
  assign unit_funcs[2] = fnrst_dispatch.funcs;
  assign unit_funcs[3] = fnrst_key.funcs;
  assign unit_flr[0] = fnrst_qm.flr;
  assign unit_flr[1] = fnrst_dma.flr;
  assign unit_flr[2] = fnrst_dispatch.flr;
  assign unit_flr[3] = fnrst_key.flr;
  assign unit_all = {fnrst_key.all, fnrst_dispatch.all, fnrst_dma.all, fnrst_qm.all};
  assign fnrst_qm.ack = unit_ack[0];
  assign fnrst_dma.ack = unit_ack[1];
  assign fnrst_dispatch.ack = unit_ack[2];
  assign fnrst_key.ack = unit_ack[3];

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    initial begin
      forever begin
        @(negedge clk);
        if (unit_valid[u] && rst_n) begin
          automatic int delay = ack_delay[u];
          while (delay > 0 && rst_n) begin
            @(negedge clk);
            delay--;
          end
          if (rst_n) begin
            unit_ack[u] = 1'b1;
            @(negedge clk);
            unit_ack[u] = 1'b0;
          end
          while (unit_valid[u]) @(negedge clk);
        end
      end
    end
  end

  // CHECKS
  int    errors = 0;
  string first_error = "";

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      if (errors == 0) first_error = message;
      errors++;
      $display("%0t ERROR %s", $time, message);
    end
  endtask

  task automatic verdict(input string name);
    if (errors == 0) $display("TEST %s PASS", name);
    else $display("TEST %s FAIL %s (%0d errors)", name, first_error, errors);
    errors = 0;
    first_error = "";
  endtask

  // PULSE MONITORS
  int ring_reset_count[NUM_QUEUES];
  int tail_error_count[NUM_QUEUES];
  int key_cmd_count = 0;
  logic [31:0] last_key_cmd;
  int flr_done_count[NUM_FUNCS];

  typedef struct {
    logic [NUM_FUNCS-1:0] funcs;
    logic [NUM_FUNCS-1:0] flr;
    bit                   all;
    longint               start;
  } request_t;
  request_t served[$];

  // Reference of the set rules: waiting requests, the set they form, its flr_done mask
  logic [NUM_FUNCS-1:0] model_pending = '0;
  logic [NUM_FUNCS-1:0] model_pending_flr = '0;
  logic [NUM_FUNCS-1:0] model_done = '0;
  logic [NUM_FUNCS-1:0] expect_funcs = '0;
  logic [NUM_FUNCS-1:0] expect_flr = '0;
  logic [NUM_FUNCS-1:0] enable_seen = '1;
  bit                   expect_start = 1'b0;
  logic                 was_valid = 1'b0;
  logic [NUM_UNITS-1:0] acked_now = '0;
  logic [NUM_UNITS-1:0] previous_ack = '0;
  longint               cycle = 0;
  longint               request_cycle[NUM_FUNCS];  // oldest FLR request not yet in a set
  longint               set_request_cycle[NUM_FUNCS];  // that request, once its set runs
  longint               worst_done = 0;
  logic [NUM_FUNCS-1:0] waiting_now;
  logic [NUM_FUNCS-1:0] waiting_flr_now;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_pending = '0;
      model_pending_flr = '0;
      expect_start = 1'b0;
      was_valid = 1'b0;
      enable_seen = '0;
      foreach (request_cycle[f]) request_cycle[f] = -1;
      foreach (set_request_cycle[f]) set_request_cycle[f] = -1;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (qcfg.ring_reset[q]) ring_reset_count[q]++;
        if (qcfg.tail_error[q]) tail_error_count[q]++;
      end
      for (int f = 0; f < NUM_FUNCS; f++) if (flr_done[f]) flr_done_count[f]++;
      if (key_cmd_valid) begin
        key_cmd_count++;
        last_key_cmd = {22'b0, key_cmd_all, 4'b0, key_cmd_slot};
      end
      check(unit_valid == '0 || unit_valid == '1, "reset bus valids differ between units");
      for (int u = 1; u < NUM_UNITS; u++) begin
        check(
            !unit_valid[0] || (unit_funcs[u] == unit_funcs[0] && unit_all[u] == unit_all[0] &&
                                 unit_flr[u] == unit_flr[0]),
            "reset bus fields differ");
      end

      // Set start, one cycle after the model decided it
      if (unit_valid[0] && !was_valid) begin
        check(expect_start, "set started with no request waiting");
        check(unit_funcs[0] == expect_funcs && unit_flr[0] == expect_flr &&
              unit_all[0] == expect_flr[0], $sformatf(
              "set funcs %h flr %h all %0b, expected %h %h", unit_funcs[0], unit_flr[0],
              unit_all[0], expect_funcs, expect_flr));
        served.push_back('{funcs: unit_funcs[0], flr: unit_flr[0], all: unit_all[0], start: cycle});
        acked_now = '0;
      end else if (!unit_valid[0] && was_valid) begin
        check(!expect_start, "waiting requests did not start a set");
      end else if (!unit_valid[0]) begin
        check(!expect_start, "set did not start in the cycle after its requests");
      end
      if (unit_valid[0]) begin
        check(unit_funcs[0] == served[$].funcs && unit_flr[0] == served[$].flr,
              "set changed while valid");
        acked_now |= unit_ack;
      end

      // Set end, flr_done for the set's FLR functions only, in the cycle of the last ack
      if (!unit_valid[0] && was_valid) begin
        check(acked_now == '1, "reset bus valid fell before every unit acknowledged");
        check(previous_ack != '0, "reset bus valid did not fall right after the last ack");
      end
      if (unit_valid[0] && acked_now == '1) begin
        check(flr_done == model_done, $sformatf(
              "flr_done %h at the end of set %h, expected %h", flr_done, served[$].funcs, model_done));
        for (int f = 0; f < NUM_FUNCS; f++) begin
          if (flr_done[f] && set_request_cycle[f] >= 0) begin
            if (cycle - set_request_cycle[f] > worst_done) worst_done = cycle - set_request_cycle[f];
          end
        end
      end else begin
        check(flr_done == '0, "flr_done outside the last cycle of a set");
      end

      // Requests of this cycle, and the set they start when the bus is idle
      waiting_now = model_pending | flr_req | (enable_seen & ~func_enable);
      waiting_flr_now = model_pending_flr | flr_req;
      for (int f = 0; f < NUM_FUNCS; f++) begin
        if (flr_req[f] && request_cycle[f] < 0) request_cycle[f] = cycle;
      end
      expect_start = !unit_valid[0] && (waiting_now != '0);
      if (expect_start) begin
        expect_funcs = waiting_flr_now[0] ? '1 : waiting_now;
        expect_flr = waiting_flr_now[0] ? '1 : waiting_flr_now;
        model_done = waiting_flr_now;
        for (int f = 0; f < NUM_FUNCS; f++) begin
          set_request_cycle[f] = request_cycle[f];
          request_cycle[f] = -1;
        end
        model_pending = '0;
        model_pending_flr = '0;
      end else begin
        model_pending = waiting_now;
        model_pending_flr = waiting_flr_now;
      end
      enable_seen = func_enable;
      was_valid = unit_valid[0];
      previous_ack = unit_ack;
    end
  end

  // REGISTER ACCESS
  function automatic logic [AXIL_ADDR_BITS-1:0] reg_addr(input int page, input int offset);
    return AXIL_ADDR_BITS'(page * 4096 + offset);
  endfunction

  task automatic write_reg_steps(input int page, input int offset, input logic [31:0] data,
                                 input logic [3:0] strb, input int aw_wait, input int w_wait,
                                 input int b_wait);
    fork
      begin
        repeat (aw_wait) @(negedge clk);
        s_axil_awvalid = 1'b1;
        s_axil_awaddr  = reg_addr(page, offset);
        while (!s_axil_awready) @(negedge clk);
        @(negedge clk);
        s_axil_awvalid = 1'b0;
      end
      begin
        repeat (w_wait) @(negedge clk);
        s_axil_wvalid = 1'b1;
        s_axil_wdata  = data;
        s_axil_wstrb  = strb;
        while (!s_axil_wready) @(negedge clk);
        @(negedge clk);
        s_axil_wvalid = 1'b0;
      end
    join
    while (!s_axil_bvalid) @(negedge clk);
    repeat (b_wait) begin
      @(negedge clk);
      check(s_axil_bvalid, "write response dropped before bready");
    end
    check(s_axil_bresp == AXI_RESP_OKAY, "write response not OKAY");
    s_axil_bready = 1'b1;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  // Bus accesses run in a process of their own for each direction, and the tasks of
  // the same name only hand them over, so Verilator compiles them once instead of
  // inlining them at every call.
  int write_reg_page;
  int write_reg_offset;
  logic [31:0] write_reg_data;
  logic [3:0] write_reg_strb;
  int write_reg_aw_wait;
  int write_reg_w_wait;
  int write_reg_b_wait;
  int writes_asked = 0;
  int writes_done = 0;

  initial begin
    forever begin
      wait (writes_asked != writes_done);
      write_reg_steps(write_reg_page, write_reg_offset, write_reg_data, write_reg_strb,
                      write_reg_aw_wait, write_reg_w_wait, write_reg_b_wait);
      writes_done++;
    end
  end

  task automatic write_reg(input int page, input int offset, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input int aw_wait = 0,
                           input int w_wait = 0, input int b_wait = 0);
    write_reg_page = page;
    write_reg_offset = offset;
    write_reg_data = data;
    write_reg_strb = strb;
    write_reg_aw_wait = aw_wait;
    write_reg_w_wait = w_wait;
    write_reg_b_wait = b_wait;
    writes_asked++;
    wait (writes_done == writes_asked);
  endtask

  task automatic read_reg_steps(input int page, input int offset, output logic [31:0] data,
                                input int r_wait);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = reg_addr(page, offset);
    while (!s_axil_arready) @(negedge clk);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    data = s_axil_rdata;
    repeat (r_wait) begin
      @(negedge clk);
      check(s_axil_rvalid && s_axil_rdata == data, "read response changed before rready");
    end
    check(s_axil_rresp == AXI_RESP_OKAY, "read response not OKAY");
    s_axil_rready = 1'b1;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  int read_reg_page;
  int read_reg_offset;
  logic [31:0] read_reg_data;
  int read_reg_r_wait;
  int reads_asked = 0;
  int reads_done = 0;

  initial begin
    forever begin
      wait (reads_asked != reads_done);
      read_reg_steps(read_reg_page, read_reg_offset, read_reg_data, read_reg_r_wait);
      reads_done++;
    end
  end

  task automatic read_reg(input int page, input int offset, output logic [31:0] data,
                          input int r_wait = 0);
    read_reg_page = page;
    read_reg_offset = offset;
    read_reg_r_wait = r_wait;
    reads_asked++;
    wait (reads_done == reads_asked);
    data = read_reg_data;
  endtask

  task automatic expect_reg(input int page, input int offset, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    read_reg(page, offset, data);
    check(data === expected, $sformatf(
          "%s: page %0d offset %h read %h, expected %h", what, page, offset, data, expected));
  endtask

  function automatic int qoff(input int queue, input int offset);
    return 32 * queue + offset;
  endfunction

  task automatic bind_queue(input int queue, input int func, input int weight = 1,
                            input int cap = 4);
    write_reg(0, QUEUE_BIND + 4 * queue, {12'b0, 4'(cap), 8'(weight), 2'b0, 6'(func)});
  endtask

  task automatic wait_reset_idle();
    while (unit_valid[0] || dut.u_fnrst.pending != '0) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  // TESTS
  task automatic test_reset_values();
    logic [31:0] data;
    check(!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid,
          "ready or valid high during reset");
    check(flr_done == '0, "flr_done during reset");

    // Read in the first cycle after reset
    s_axil_arvalid = 1'b1;
    s_axil_araddr = reg_addr(0, BLOCK_ID);
    rst_n = 1'b1;
    @(posedge clk);
    check(s_axil_arready && s_axil_awready && s_axil_wready,
          "register port not ready in the first cycle after reset");
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    check(s_axil_rdata == BLOCK_ID_VALUE, $sformatf("BLOCK_ID read %h", s_axil_rdata));
    s_axil_rready = 1'b1;
    @(negedge clk);
    s_axil_rready = 1'b0;

    expect_reg(0, BLOCK_STATUS, 32'h4, "BLOCK_STATUS before scrub");
    expect_reg(0, QUEUE_BIND + 4 * 17, BIND_RESET, "QUEUE_BIND reset");
    expect_reg(0, FUNC_CAP + 4 * 40, 32'd16, "FUNC_CAP reset");
    expect_reg(0, KEY_BUSY, 32'd0, "KEY_BUSY reset");
    /*verilator unroll_disable*/
    for (int offset = 0; offset < 32; offset += 4) begin
      if (offset == STATUS) continue;
      expect_reg(0, qoff(9, offset), 32'd0, "queue block reset");
    end
    expect_reg(0, qoff(9, STATUS), {8'd10, 3'b0, 5'b00001, 4'b0, 12'd27}, "STATUS reset");
    check(
        qcfg.log2_size[3] == 0 && qcfg.weight[3] == 1 && qcfg.queue_cap[3] == 4 &&
          qcfg.func_cap[63] == 16 && qcfg.enable == '0,
        "configuration outputs after reset");
    check(qcfg.func_enable == '1, "fetch enables after reset");
    scrub_done = 1'b1;
    expect_reg(0, BLOCK_STATUS, 32'h5, "BLOCK_STATUS after scrub");
    verdict("regs_reset_values");
  endtask

  task automatic test_queue_block();
    int count_before;
    write_reg(0, qoff(3, SQ_BASE_LO), 32'h1234_5678);
    write_reg(0, qoff(3, SQ_BASE_HI), 32'h9ABC_DEF0);
    write_reg(0, qoff(3, CQ_BASE_LO), 32'h8765_4321);
    write_reg(0, qoff(3, CQ_BASE_HI), 32'h0FED_CBA9);
    count_before = ring_reset_count[3];
    write_reg(0, qoff(3, CONFIG), 32'h0000_0305);
    repeat (2) @(negedge clk);
    check(ring_reset_count[3] == count_before + 1, "accepted CONFIG gave no ring_reset pulse");
    expect_reg(0, qoff(3, SQ_BASE_LO), 32'h1234_5640, "SQ_BASE_LO low bits");
    expect_reg(0, qoff(3, SQ_BASE_HI), 32'h9ABC_DEF0, "SQ_BASE_HI");
    expect_reg(0, qoff(3, CQ_BASE_LO), 32'h8765_4320, "CQ_BASE_LO low bits");
    expect_reg(0, qoff(3, CQ_BASE_HI), 32'h0FED_CBA9, "CQ_BASE_HI");
    expect_reg(0, qoff(3, CONFIG), 32'h0000_0305, "CONFIG");
    check(qcfg.sq_base[3] == 64'h9ABC_DEF0_1234_5640, "qcfg.sq_base");
    check(qcfg.cq_base[3] == 64'h0FED_CBA9_8765_4320, "qcfg.cq_base");
    check(qcfg.log2_size[3] == 5 && qcfg.enable[3] && qcfg.irq_enable[3], "qcfg config fields");

    // Doorbells
    write_reg(0, qoff(3, SQ_TAIL), 32'hFFFF_F01F);
    expect_reg(0, qoff(3, SQ_TAIL), 32'h1F, "SQ_TAIL upper bits dropped");
    write_reg(0, qoff(3, CQ_HEAD), 32'd7);
    expect_reg(0, qoff(3, CQ_HEAD), 32'd7, "CQ_HEAD");
    check(qcfg.sq_tail[3] == 12'h1F && qcfg.cq_head[3] == 12'd7, "qcfg doorbells");
    count_before = tail_error_count[3];
    write_reg(0, qoff(3, SQ_TAIL), 32'd32);
    repeat (2) @(negedge clk);
    check(tail_error_count[3] == count_before + 1,
          "no tail_error pulse for a doorbell past the ring");
    expect_reg(0, qoff(3, SQ_TAIL), 32'h1F, "out-of-range SQ_TAIL stored");
    expect_reg(0, qoff(3, STATUS), {8'd4, 3'b0, 5'b01011, 4'b0, 12'd9}, "STATUS doorbell error");
    write_reg(0, qoff(3, CQ_HEAD), 32'd40);
    repeat (2) @(negedge clk);
    check(tail_error_count[3] == count_before + 2,
          "no tail_error pulse for a CQ_HEAD past the ring");
    expect_reg(0, qoff(3, CQ_HEAD), 32'd7, "out-of-range CQ_HEAD stored");

    // Byte offset bits are ignored
    write_reg(0, qoff(3, CQ_HEAD) + 3, 32'd9);
    expect_reg(0, qoff(3, CQ_HEAD) + 2, 32'd9, "CQ_HEAD through an unaligned address");
    write_reg(0, qoff(3, CQ_HEAD), 32'd7);

    // Partial strobes are ignored
    write_reg(0, qoff(3, CQ_HEAD), 32'd3, 4'h7);
    expect_reg(0, qoff(3, CQ_HEAD), 32'd7, "partial-strobe write stored");

    // Disable, then an accepted CONFIG clears doorbells and errors
    write_reg(0, qoff(3, CONFIG), 32'h0000_0005);
    count_before = ring_reset_count[3];
    write_reg(0, qoff(3, CONFIG), 32'h0000_0104);
    repeat (2) @(negedge clk);
    check(ring_reset_count[3] == count_before + 1, "re-enabling CONFIG gave no ring_reset pulse");
    expect_reg(0, qoff(3, SQ_TAIL), 32'd0, "SQ_TAIL after ring reset");
    expect_reg(0, qoff(3, CQ_HEAD), 32'd0, "CQ_HEAD after ring reset");
    expect_reg(0, qoff(3, STATUS), {8'd4, 3'b0, 5'b00001, 4'b0, 12'd9}, "STATUS after ring reset");
    write_reg(0, qoff(3, SQ_TAIL), 32'd15);
    write_reg(0, qoff(3, SQ_TAIL), 32'd16);
    expect_reg(0, qoff(3, SQ_TAIL), 32'd15, "SQ_TAIL at ring size stored");
    write_reg(0, qoff(3, CONFIG), 32'h0000_0004);
    write_reg(0, qoff(3, CONFIG), 32'h0000_000C);
    write_reg(0, qoff(3, SQ_TAIL), 32'hFFF);
    expect_reg(0, qoff(3, SQ_TAIL), 32'hFFF, "SQ_TAIL in a 4,096-entry ring");
    verdict("regs_queue_block");
  endtask

  task automatic test_access_rules();
    int count_before;
    // Ignored writes while enabled
    write_reg(0, qoff(4, SQ_BASE_LO), 32'h0000_1000);
    write_reg(0, qoff(4, CONFIG), 32'h0000_0106);
    write_reg(0, qoff(4, SQ_BASE_LO), 32'h0000_1000);
    expect_reg(0, qoff(4, STATUS), {8'd5, 3'b0, 5'b00001, 4'b0, 12'd12},
               "equal base write flagged");
    write_reg(0, qoff(4, SQ_BASE_LO), 32'h0000_2000);
    expect_reg(0, qoff(4, SQ_BASE_LO), 32'h0000_1000, "base written while enabled");
    expect_reg(0, qoff(4, STATUS), {8'd5, 3'b0, 5'b00101, 4'b0, 12'd12},
               "CFG_IGNORED after base write");
    write_reg(0, qoff(4, STATUS), 32'hFFFB_FFFF);
    expect_reg(0, qoff(4, STATUS), {8'd5, 3'b0, 5'b00101, 4'b0, 12'd12},
               "STATUS write without the CFG_IGNORED bit");
    write_reg(0, qoff(4, STATUS), 32'h0004_0000);
    expect_reg(0, qoff(4, STATUS), {8'd5, 3'b0, 5'b00001, 4'b0, 12'd12}, "CFG_IGNORED W1C");

    // CONFIG while enabled changes only the enables
    count_before = ring_reset_count[4];
    write_reg(0, qoff(4, CONFIG), 32'h0000_0208);
    repeat (2) @(negedge clk);
    check(ring_reset_count[4] == count_before, "ring_reset from a CONFIG write while enabled");
    expect_reg(0, qoff(4, CONFIG), 32'h0000_0206, "CONFIG while enabled");
    expect_reg(0, qoff(4, STATUS), {8'd5, 3'b0, 5'b00101, 4'b0, 12'd12},
               "CFG_IGNORED after size change");
    write_reg(0, qoff(4, STATUS), 32'h0004_0000);

    // Disabled but not IDLE
    qm_idle[4] = 1'b0;
    write_reg(0, qoff(4, CQ_BASE_HI), 32'h55);
    expect_reg(0, qoff(4, CQ_BASE_HI), 32'h0, "base written while not IDLE");
    write_reg(0, qoff(4, CONFIG), 32'h0000_0107);
    repeat (2) @(negedge clk);
    check(ring_reset_count[4] == count_before, "ring_reset while not IDLE");
    expect_reg(0, qoff(4, CONFIG), 32'h0000_0106, "CONFIG while not IDLE");
    bind_queue(4, 2, 3, 5);
    expect_reg(0, QUEUE_BIND + 16, 32'h0005_0300, "binding changed while not IDLE");
    check(qcfg.weight[4] == 3 && qcfg.queue_cap[4] == 5, "weight and cap not applied at once");
    expect_reg(0, qoff(4, STATUS), {8'd5, 3'b0, 5'b00100, 4'b0, 12'd12},
               "CFG_IGNORED after binding");
    write_reg(0, qoff(4, STATUS), 32'h0004_0000);
    bind_queue(4, 0, 7, 6);
    expect_reg(0, qoff(4, STATUS), {8'd5, 3'b0, 5'b00000, 4'b0, 12'd12}, "same binding flagged");
    qm_idle[4] = 1'b1;

    // Illegal sizes while quiet
    write_reg(0, qoff(4, CONFIG), 32'h0000_0006);
    write_reg(0, qoff(4, STATUS), 32'h0004_0000);
    count_before = ring_reset_count[4];
    write_reg(0, qoff(4, CONFIG), 32'h0000_030D);
    write_reg(0, qoff(4, CONFIG), 32'h0000_0001);
    repeat (2) @(negedge clk);
    check(ring_reset_count[4] == count_before, "ring_reset for an illegal size");
    expect_reg(0, qoff(4, CONFIG), 32'h0000_0006, "illegal size stored");
    expect_reg(0, qoff(4, STATUS), {8'd5, 3'b0, 5'b00101, 4'b0, 12'd12},
               "CFG_IGNORED for an illegal size");
    write_reg(0, qoff(4, STATUS), 32'h0004_0000);

    // Binding moves the live block to the VF page
    bind_queue(5, 7, 2, 3);
    write_reg(7, qoff(5, SQ_BASE_HI), 32'hCAFE);
    expect_reg(7, qoff(5, SQ_BASE_HI), 32'hCAFE, "queue block in the bound VF page");
    expect_reg(0, qoff(5, SQ_BASE_HI), 32'h0, "queue block in the PF page after rebinding");
    expect_reg(3, qoff(5, SQ_BASE_HI), 32'h0, "queue block in another VF page");
    write_reg(3, qoff(5, SQ_BASE_HI), 32'hBEEF);
    write_reg(0, qoff(5, SQ_BASE_HI), 32'hBEEF);
    expect_reg(7, qoff(5, SQ_BASE_HI), 32'hCAFE, "queue block written from another page");
    check(qcfg.bind_func[5] == 7, "qcfg.bind_func");

    // PF-only registers
    expect_reg(7, QUEUE_BIND + 20, 32'h0, "QUEUE_BIND in a VF page");
    expect_reg(7, FUNC_CAP, 32'h0, "FUNC_CAP in a VF page");
    write_reg(7, FUNC_CAP + 4 * 7, 32'd3);
    expect_reg(0, FUNC_CAP + 4 * 7, 32'd16, "FUNC_CAP written from a VF page");
    write_reg(0, FUNC_CAP + 4 * 7, 32'h0000_00E3);
    expect_reg(0, FUNC_CAP + 4 * 7, 32'd3, "FUNC_CAP");
    check(qcfg.func_cap[7] == 3, "qcfg.func_cap");
    write_reg(0, 'h7FC + 'h200, 32'hFFFF_FFFF);
    expect_reg(0, 'h9FC, 32'd31, "FUNC_CAP 63");
    expect_reg(0, 'hB00, 32'd0, "unlisted offset");

    // Key commands
    count_before = key_cmd_count;
    write_reg(7, KEY_CMD, 32'h0000_0105);
    write_reg(0, KEY_CMD, 32'h0000_0005);
    repeat (2) @(negedge clk);
    check(key_cmd_count == count_before, "key command from a VF page or without a zeroize bit");
    write_reg(0, KEY_CMD, 32'h0000_0109);
    repeat (2) @(negedge clk);
    check(key_cmd_count == count_before + 1 && last_key_cmd == 32'h0000_0009,
          "ZEROIZE_SLOT command");
    write_reg(0, KEY_CMD, 32'h0000_0200);
    repeat (2) @(negedge clk);
    check(key_cmd_count == count_before + 2 && last_key_cmd == 32'h0000_0200,
          "ZEROIZE_ALL command");
    expect_reg(0, KEY_CMD, 32'h0, "KEY_CMD read");
    key_busy = 1'b1;
    slot_valid[6] = 1'b1;
    slot_loading[7] = 1'b1;
    slot_type[6] = 4'd1;
    slot_gen[6] = 16'hABCD;
    expect_reg(0, KEY_BUSY, 32'd1, "KEY_BUSY");
    expect_reg(0, SLOT_STATUS + 24, 32'hABCD_0011, "SLOT_STATUS valid slot");
    expect_reg(0, SLOT_STATUS + 28, {slot_gen[7], 16'h0002}, "SLOT_STATUS loading slot");
    expect_reg(2, SLOT_STATUS + 24, 32'h0, "SLOT_STATUS in a VF page");
    key_busy = 1'b0;

    // Global registers in every page
    tamper = 1'b1;
    func_enable[9] = 1'b0;
    expect_reg(9, BLOCK_ID, BLOCK_ID_VALUE, "BLOCK_ID in a VF page");
    expect_reg(9, BLOCK_STATUS, 32'h3, "BLOCK_STATUS of a disabled VF");
    expect_reg(8, BLOCK_STATUS, 32'h7, "BLOCK_STATUS of an enabled VF");
    tamper = 1'b0;
    func_enable[9] = 1'b1;
    wait_reset_idle();
    verdict("regs_access_rules");
  endtask

  task automatic test_channels();
    logic [31:0] data;
    // W ahead of AW, AW ahead of W, slow B and R
    write_reg(0, qoff(6, SQ_BASE_HI), 32'h1111, 4'hF, 5, 0, 3);
    write_reg(0, qoff(6, CQ_BASE_HI), 32'h2222, 4'hF, 0, 6, 0);
    write_reg(0, qoff(6, SQ_BASE_LO), 32'h3340, 4'hF, 2, 2, 4);
    read_reg(0, qoff(6, SQ_BASE_HI), data, 5);
    check(data == 32'h1111, "read after W-first write");
    read_reg(0, qoff(6, CQ_BASE_HI), data, 0);
    check(data == 32'h2222, "read after AW-first write");

    // A read and a write in flight together
    fork
      write_reg(0, qoff(6, CQ_BASE_LO), 32'h4450, 4'hF, 1, 3, 2);
      begin
        read_reg(0, qoff(6, SQ_BASE_LO), data, 2);
        check(data == 32'h3340, "read beside a write");
      end
    join
    expect_reg(0, qoff(6, CQ_BASE_LO), 32'h4450, "write beside a read");

    // Second AW waits for the first write's response
    fork
      write_reg(0, qoff(6, SQ_TAIL), 32'd1, 4'hF, 0, 0, 6);
      begin
        @(negedge clk);
        @(negedge clk);
        check(!s_axil_awready, "second write address accepted during a write");
      end
    join
    verdict("regs_channels");
  endtask

  task automatic test_function_reset();
    logic [31:0] data;

    // VF 5 owns queue 10 and VF 9 owns queue 11
    bind_queue(10, 5, 4, 2);
    bind_queue(11, 9, 1, 4);
    write_reg(5, qoff(10, SQ_BASE_LO), 32'h0000_4000);
    write_reg(5, qoff(10, CONFIG), 32'h0000_0304);
    write_reg(5, qoff(10, SQ_TAIL), 32'd2);
    write_reg(9, qoff(11, CQ_BASE_LO), 32'h0000_8000);
    write_reg(9, qoff(11, CONFIG), 32'h0000_0105);
    write_reg(9, qoff(11, CQ_HEAD), 32'd6);
    write_reg(0, FUNC_CAP + 20, 32'd9);
    served.delete();

    // Two FLRs and a disable form one set, an FLR during its service forms the next
    ack_delay[2] = 40;
    @(negedge clk);
    flr_req[5] = 1'b1;
    flr_req[2] = 1'b1;
    func_enable[9] = 1'b0;
    @(negedge clk);
    flr_req = '0;
    check(unit_valid[0] && unit_funcs[0] == ((64'd1 << 2) | (64'd1 << 5) | (64'd1 << 9)),
          "set in service in the cycle after its requests");
    repeat (3) @(negedge clk);
    check(qcfg.func_enable[5] == 1'b0 && qcfg.func_enable[2] == 1'b0,
          "fetch enable of a function in reset");
    check(qcfg.flr_waiting == '0, "FLR shown waiting while its set is in service");
    expect_reg(5, BLOCK_ID, 32'h0, "page of a function in reset");
    write_reg(5, qoff(10, SQ_TAIL), 32'd3);
    @(negedge clk);
    flr_req[1] = 1'b1;
    @(negedge clk);
    flr_req = '0;
    @(negedge clk);
    check(qcfg.func_enable[1] == 1'b0, "fetch enable of a function waiting for the next set");
    check(qcfg.flr_waiting == (64'd1 << 1), "FLR waiting for the next set");
    ack_delay[2] = 9;
    wait_reset_idle();
    func_enable[9] = 1'b1;

    check(served.size() == 2, $sformatf("%0d sets served", served.size()));
    if (served.size() == 2) begin
      check(served[0].funcs == ((64'd1 << 2) | (64'd1 << 5) | (64'd1 << 9)) &&
            served[0].flr == ((64'd1 << 2) | (64'd1 << 5)) && !served[0].all,
            "first set");
      check(served[1].funcs == (64'd1 << 1) && served[1].flr == (64'd1 << 1) && !served[1].all,
            "second set");
    end
    check(
        flr_done_count[5] == 1 && flr_done_count[2] == 1 && flr_done_count[1] == 1 &&
          flr_done_count[9] == 0,
        "flr_done pulses");

    // Queue block of VF 5 is back at reset, binding and FUNC_CAP stay, VF 9 keeps everything
    expect_reg(5, qoff(10, SQ_BASE_LO), 32'h0, "SQ_BASE_LO after FLR");
    expect_reg(5, qoff(10, CONFIG), 32'h0, "CONFIG after FLR");
    expect_reg(5, qoff(10, SQ_TAIL), 32'h0, "SQ_TAIL after FLR");
    expect_reg(0, QUEUE_BIND + 40, 32'h0002_0405, "binding after FLR");
    expect_reg(0, FUNC_CAP + 20, 32'd9, "FUNC_CAP after VF FLR");
    expect_reg(9, qoff(11, CQ_BASE_LO), 32'h0000_8000, "CQ_BASE_LO after function disable");
    expect_reg(9, qoff(11, CONFIG), 32'h0000_0105, "CONFIG after function disable");
    expect_reg(9, qoff(11, CQ_HEAD), 32'd6, "CQ_HEAD after function disable");
    check(qcfg.func_enable == '1, "fetch enables after the resets");
    expect_reg(0, qoff(3, CONFIG), 32'h0000_000C, "PF queue after VF resets");

    // Writes to the page while its reset runs are dropped
    ack_delay[1] = 60;
    @(negedge clk);
    flr_req[5] = 1'b1;
    @(negedge clk);
    flr_req = '0;
    while (!unit_valid[0]) @(negedge clk);
    write_reg(5, qoff(10, SQ_BASE_LO), 32'h0000_7700);
    write_reg(0, QUEUE_BIND + 40, 32'h0003_0505);
    expect_reg(5, qoff(10, SQ_BASE_LO), 32'h0, "page read during its reset");
    check(unit_valid[0], "reset ended before the page checks");
    ack_delay[1] = 5;
    wait_reset_idle();
    expect_reg(5, qoff(10, SQ_BASE_LO), 32'h0, "write to a page during its reset");
    expect_reg(0, QUEUE_BIND + 40, 32'h0003_0505, "PF write during a VF reset");

    // PF FLR resets every page and the PF registers
    served.delete();
    write_reg(0, qoff(3, SQ_TAIL), 32'd100);
    flr_req[0] = 1'b1;
    @(negedge clk);
    flr_req = '0;
    repeat (3) @(negedge clk);
    check(qcfg.func_enable == '0, "fetch enables during a PF FLR");
    expect_reg(9, BLOCK_ID, 32'h0, "VF page during a PF FLR");
    wait_reset_idle();
    check(served.size() == 1 && served[0].all && served[0].flr == '1 && served[0].funcs == '1,
          "PF FLR set on the reset bus");
    check(flr_done_count[0] == 1, "flr_done[0] after a PF FLR");
    expect_reg(0, QUEUE_BIND + 40, BIND_RESET, "binding after PF FLR");
    expect_reg(0, FUNC_CAP + 20, 32'd16, "FUNC_CAP after PF FLR");
    expect_reg(0, qoff(3, SQ_TAIL), 32'd0, "PF queue after PF FLR");
    expect_reg(0, qoff(11, CONFIG), 32'd0, "VF queue after PF FLR");
    expect_reg(0, qoff(4, CONFIG), 32'd0, "queue block after PF FLR");
    check(qcfg.weight[4] == 1 && qcfg.queue_cap[4] == 4 && qcfg.bind_func[5] == 0,
          "binding outputs after PF FLR");
    verdict("regs_function_reset");
  endtask

  // SETS THAT MEET
  task automatic clear_counts();
    served.delete();
    /*verilator unroll_disable*/
    for (int f = 0; f < NUM_FUNCS; f++) flr_done_count[f] = 0;
  endtask

  task automatic pulse_flr(input logic [NUM_FUNCS-1:0] funcs);
    flr_req = funcs;
    @(negedge clk);
    flr_req = '0;
  endtask

  task automatic test_sets_meet();
    // Queue 20 on VF 6 and queue 21 on VF 7 show which queue blocks a set clears
    bind_queue(20, 6);
    bind_queue(21, 7);
    write_reg(6, qoff(20, SQ_BASE_LO), 32'h0000_1000);
    write_reg(7, qoff(21, SQ_BASE_LO), 32'h0000_2000);

    // FLR of f while f is in service, then two FLRs of g while g waits
    clear_counts();
    ack_delay[3] = 50;
    pulse_flr(64'd1 << 6);
    repeat (4) @(negedge clk);
    pulse_flr(64'd1 << 6);
    pulse_flr(64'd1 << 3);
    repeat (5) @(negedge clk);
    pulse_flr(64'd1 << 3);
    ack_delay[3] = 3;
    wait_reset_idle();
    check(served.size() == 2, $sformatf("repeated FLRs: %0d sets", served.size()));
    if (served.size() == 2) begin
      check(served[0].funcs == (64'd1 << 6), "repeated FLRs: first set");
      check(served[1].funcs == ((64'd1 << 6) | (64'd1 << 3)), "repeated FLRs: second set");
    end
    check(flr_done_count[6] == 2 && flr_done_count[3] == 1, $sformatf(
          "repeated FLRs: flr_done counts %0d and %0d", flr_done_count[6], flr_done_count[3]));

    // FLR of f and a falling enable of g in one set, and of f itself in the next
    clear_counts();
    write_reg(7, qoff(21, SQ_BASE_LO), 32'h0000_2000);
    func_enable[7] = 1'b0;
    pulse_flr(64'd1 << 6);
    func_enable[7] = 1'b1;
    wait_reset_idle();
    expect_reg(7, qoff(21, SQ_BASE_LO), 32'h0000_2000, "queue block of a disabled function");
    func_enable[6] = 1'b0;
    pulse_flr(64'd1 << 6);
    func_enable[6] = 1'b1;
    wait_reset_idle();
    check(served.size() == 2, $sformatf("FLR and disable: %0d sets", served.size()));
    if (served.size() == 2) begin
      check(served[0].funcs == ((64'd1 << 6) | (64'd1 << 7)) && served[0].flr == (64'd1 << 6),
            "FLR of f and disable of g in one set");
      check(served[1].funcs == (64'd1 << 6) && served[1].flr == (64'd1 << 6),
            "FLR and disable of one function");
    end
    check(flr_done_count[6] == 2 && flr_done_count[7] == 0, "FLR and disable: flr_done");

    // PF FLR while a VF set is in service, then a PF FLR with a VF FLR in one cycle
    clear_counts();
    write_reg(7, qoff(21, SQ_BASE_LO), 32'h0000_2000);
    ack_delay[0] = 30;
    pulse_flr(64'd1 << 6);
    repeat (5) @(negedge clk);
    pulse_flr(64'd1);
    repeat (2) @(negedge clk);
    check(qcfg.func_enable == '0, "fetch enables while a PF FLR waits");
    expect_reg(7, qoff(21, SQ_BASE_LO), 32'h0, "VF page while a PF FLR waits");
    ack_delay[0] = 2;
    wait_reset_idle();
    pulse_flr((64'd1 << 0) | (64'd1 << 8));
    wait_reset_idle();
    check(served.size() == 3, $sformatf("PF FLR after VFs: %0d sets", served.size()));
    if (served.size() == 3) begin
      check(served[0].funcs == (64'd1 << 6) && !served[0].all, "VF set before the PF FLR");
      check(served[1].all && served[1].funcs == '1 && served[1].flr == '1, "PF set");
      check(served[2].all && served[2].funcs == '1, "PF and VF set");
    end
    check(flr_done_count[6] == 1 && flr_done_count[0] == 2 && flr_done_count[8] == 1 &&
          flr_done_count[7] == 0, "PF FLR after VFs: flr_done");
    expect_reg(0, QUEUE_BIND + 4 * 21, BIND_RESET, "binding after the PF sets");
    verdict("regs_sets_meet");
  endtask

  // ACCESS IN THE FIRST CYCLE AFTER A SET
  // The write's address and data are offered in the cycle after flr_done, so
  // the first access the page takes after its reset must be applied.
  task automatic test_access_after_set();
    logic [31:0] data;
    bind_queue(22, 9);
    write_reg(9, qoff(22, CQ_BASE_LO), 32'h0000_3000);
    ack_delay[2] = 20;
    clear_counts();
    pulse_flr(64'd1 << 9);
    while (flr_done_count[9] == 0) @(negedge clk);
    write_reg(9, qoff(22, CQ_BASE_LO), 32'h0000_5000);
    expect_reg(9, qoff(22, CQ_BASE_LO), 32'h0000_5000, "write in the first cycle after a set");
    pulse_flr(64'd1 << 9);
    while (flr_done_count[9] == 1) @(negedge clk);
    read_reg(9, BLOCK_ID, data);
    check(data == BLOCK_ID_VALUE, "read in the first cycle after a set");
    expect_reg(9, qoff(22, CQ_BASE_LO), 32'h0, "queue block after the second set");
    ack_delay[2] = 9;
    wait_reset_idle();
    verdict("regs_access_after_set");
  endtask

  // BLOCK RESET DURING A SET
  // rst_n in mid-set drops the set and its waiting requests, and the port
  // takes an access in the first cycle after rst_n rises.
  task automatic test_reset_during_set();
    clear_counts();
    ack_delay[1] = 200;
    pulse_flr(64'd1 << 4);
    repeat (10) @(negedge clk);
    pulse_flr(64'd1 << 11);
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    ack_delay[1] = 5;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = reg_addr(4, BLOCK_ID);
    rst_n = 1'b1;
    @(posedge clk);
    check(s_axil_arready, "register port not ready in the first cycle after rst_n");
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    check(s_axil_rdata == BLOCK_ID_VALUE, "read in the first cycle after rst_n");
    s_axil_rready = 1'b1;
    @(negedge clk);
    s_axil_rready = 1'b0;
    repeat (50) @(negedge clk);
    check(unit_valid == '0 && dut.u_fnrst.pending == '0, "set or request kept over rst_n");
    check(flr_done_count[4] == 0 && flr_done_count[11] == 0, "flr_done of a set cut by rst_n");
    check(qcfg.func_enable == '1, "fetch enables after rst_n");
    verdict("regs_reset_during_set");
  endtask

  // FLR IN THE FIRST CYCLE AFTER RESET, AND EVERY VF AT ONCE
  // Two functions ask together in the cycle rst_n rises and form one set. Then
  // all 63 VFs ask in one cycle. Every flr_done must come within the
  // specified 2,000 cycles of its request.
  task automatic test_flr_at_reset_end();
    int cycles;
    int done_at[2];
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    clear_counts();
    rst_n   = 1'b1;
    flr_req = (64'd1 << 12) | (64'd1 << 7);
    @(negedge clk);
    flr_req  = '0;
    cycles   = 1;
    done_at  = '{0, 0};
    while ((done_at[0] == 0 || done_at[1] == 0) && cycles < 4000) begin
      @(negedge clk);
      cycles++;
      if (flr_done_count[7] != 0 && done_at[0] == 0) done_at[0] = cycles;
      if (flr_done_count[12] != 0 && done_at[1] == 0) done_at[1] = cycles;
    end
    wait_reset_idle();
    check(served.size() == 1 && served[0].funcs == ((64'd1 << 12) | (64'd1 << 7)) &&
          served[0].flr == served[0].funcs, $sformatf("%0d sets served after reset", served.size()));
    check(flr_done_count[7] == 1 && flr_done_count[12] == 1, "flr_done pulses after reset");
    check(done_at[0] != 0 && done_at[0] <= 2000 && done_at[1] != 0 && done_at[1] <= 2000, $sformatf(
          "flr_done after %0d and %0d cycles", done_at[0], done_at[1]));
    check(qcfg.func_enable == '1, "fetch enables after the resets");

    clear_counts();
    pulse_flr(~64'd1);
    wait_reset_idle();
    check(served.size() == 1 && served[0].funcs == ~64'd1 && !served[0].all, "set of every VF");
    /*verilator unroll_disable*/
    for (int f = 1; f < NUM_FUNCS; f++) check(flr_done_count[f] == 1, $sformatf("flr_done[%0d]", f));
    check(worst_done <= 2000, $sformatf("worst flr_done after %0d cycles", worst_done));
    $display("regs: worst request to flr_done %0d cycles", worst_done);
    verdict("regs_flr_at_reset_end");
  endtask

  // TWO SETS OF 1,000 CYCLES
  // One unit holds each set for exactly 1,000 cycles with valid high. An FLR
  // sampled in the first cycle of a set waits for it and takes the next
  // one, which is the longest a request can take under that bound.
  task automatic test_set_budget();
    longint start;
    longint done;
    clear_counts();
    ack_delay[2] = 999;
    pulse_flr(64'd1 << 20);
    start = cycle;
    pulse_flr(64'd1 << 21);
    while (flr_done_count[21] == 0 && cycle - start < 4000) @(negedge clk);

    // The count rises at the edge that samples flr_done, one cycle on
    done = cycle - 1;
    ack_delay[2] = 9;
    wait_reset_idle();
    check(served.size() == 2 && served[0].funcs == (64'd1 << 20) && served[1].funcs == (64'd1 << 21),
          "sets of the budget case");
    check(flr_done_count[20] == 1 && flr_done_count[21] == 1, "flr_done of the budget case");
    check(done - start <= 2000, $sformatf(
          "flr_done %0d cycles after a request that waited a full set", done - start));
    $display("regs: request in the first cycle of a 1,000-cycle set, flr_done after %0d cycles",
             done - start);
    verdict("regs_set_budget");
  endtask

  // ILLEGAL SIZES ON A QUEUE FRESH FROM RESET
  // LOG2_SIZE 0 equals the reset value, yet an out-of-range size is refused
  // on its own rule and sets CFG_IGNORED, while IRQ_ENABLE and ENABLE take
  // effect. The same holds once the queue is enabled with its size still 0.
  task automatic test_illegal_size_after_reset();
    int count_before;
    int sizes[4] = '{0, 1, 13, 15};
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    count_before = ring_reset_count[6];

    write_reg(0, qoff(6, CONFIG), 32'h0000_0200);
    expect_reg(0, qoff(6, CONFIG), 32'h0000_0200, "CONFIG 0x200 after reset");
    expect_reg(0, qoff(6, STATUS), {8'd7, 3'b0, 5'b00101, 4'b0, 12'd18},
               "CFG_IGNORED for LOG2_SIZE 0 after reset");
    write_reg(0, qoff(6, STATUS), 32'h0004_0000);
    expect_reg(0, qoff(6, STATUS), {8'd7, 3'b0, 5'b00001, 4'b0, 12'd18},
               "CFG_IGNORED cleared after reset");

    foreach (sizes[i]) begin
      write_reg(0, qoff(6, CONFIG), 32'h0000_0000 | 32'(sizes[i]));
      expect_reg(0, qoff(6, STATUS), {8'd7, 3'b0, 5'b00101, 4'b0, 12'd18}, $sformatf(
                 "CFG_IGNORED for LOG2_SIZE %0d on a quiet queue", sizes[i]));
      write_reg(0, qoff(6, STATUS), 32'h0004_0000);
    end

    // Enabled with the size still 0
    write_reg(0, qoff(6, CONFIG), 32'h0000_0100);
    write_reg(0, qoff(6, STATUS), 32'h0004_0000);
    write_reg(0, qoff(6, CONFIG), 32'h0000_0100);
    expect_reg(0, qoff(6, CONFIG), 32'h0000_0100, "CONFIG enabled with LOG2_SIZE 0");
    expect_reg(0, qoff(6, STATUS), {8'd7, 3'b0, 5'b00101, 4'b0, 12'd18},
               "CFG_IGNORED for LOG2_SIZE 0 on an enabled queue");
    write_reg(0, qoff(6, STATUS), 32'h0004_0000);
    write_reg(0, qoff(6, CONFIG), 32'h0000_0000);
    repeat (2) @(negedge clk);
    check(ring_reset_count[6] == count_before, "ring_reset for an illegal size after reset");
    check(qcfg.log2_size[6] == 0, "illegal size stored after reset");
    verdict("regs_illegal_size_after_reset");
  endtask

  initial begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_type[s] = KEY_NONE;
      slot_gen[s]  = 16'(s * 7);
    end
    repeat (5) @(negedge clk);
    test_reset_values();
    test_queue_block();
    test_access_rules();
    test_channels();
    test_function_reset();
    test_sets_meet();
    test_access_after_set();
    test_reset_during_set();
    test_flr_at_reset_end();
    test_set_budget();
    test_illegal_size_after_reset();
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST regs_timeout FAIL simulation did not finish");
    $finish;
  end

endmodule
