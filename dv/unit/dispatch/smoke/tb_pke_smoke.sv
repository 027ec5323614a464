// Top-level smoke test: register setup, one queue, and a few jobs through memory
module tb_pke_smoke #(
    parameter int unsigned NUM_ENGINES = msl_pkg::MAX_ENGINES
);
  import msl_pkg::*;

  localparam logic [63:0] SQ_BASE = 64'h0000_0000_1000_0000;
  localparam logic [63:0] CQ_BASE = 64'h0000_0000_2000_0000;
  localparam logic [63:0] OPERAND_BASE = 64'h0000_0000_3000_0100;
  localparam logic [63:0] RESULT_BASE = 64'h0000_0000_4000_0008;
  localparam int unsigned LOG2_RING = 4;
  localparam longint TIMEOUT = 400000;

  import "DPI-C" function int tb_p256_sign(
    input  bit [255:0] e,
    input  bit [255:0] d,
    input  bit [319:0] seed,
    output bit [255:0] r,
    output bit [255:0] s
  );

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [AXIL_ADDR_BITS-1:0] s_axil_awaddr;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [AXIL_ADDR_BITS-1:0] s_axil_araddr;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_ID_BITS-1:0] m_axi_awid;
  logic [AXI_ADDR_BITS-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [AXI_USER_BITS-1:0] m_axi_awuser;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_DATA_BITS-1:0] m_axi_wdata;
  logic [AXI_STRB_BITS-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_BITS-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_BITS-1:0] m_axi_arid;
  logic [AXI_ADDR_BITS-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [AXI_USER_BITS-1:0] m_axi_aruser;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [AXI_ID_BITS-1:0] m_axi_rid;
  logic [AXI_DATA_BITS-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  logic [NUM_FUNCS-1:0] flr_done;
  logic irq_valid;
  logic [QUEUE_BITS-1:0] irq_queue;
  logic [FUNC_BITS-1:0] irq_func;
  logic entropy_ready;
  logic [63:0] entropy_data;
  longint entropy_count = 0;

  msl_pke #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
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
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awuser  (m_axi_awuser),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_aruser  (m_axi_aruser),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .flr_req       ('0),
      .flr_done      (flr_done),
      .func_enable   ('1),
      .irq_valid     (irq_valid),
      .irq_ready     (1'b1),
      .irq_queue     (irq_queue),
      .irq_func      (irq_func),
      .entropy_valid (rst_n),
      .entropy_ready (entropy_ready),
      .entropy_data  (entropy_data),
      .tamper        (1'b0)
  );

  // ENTROPY, A KNOWN SEQUENCE
  function automatic logic [63:0] entropy_word(input longint index);
    return {32'h5EED_0000 | 32'(index), 32'hA5A5_0000 ^ 32'(index * 7)};
  endfunction

  assign entropy_data = entropy_word(entropy_count);
  always @(posedge clk) if (rst_n && entropy_ready) entropy_count <= entropy_count + 1;

  // MEMORY
  logic [7:0] memory[logic [63:0]];

  function automatic logic [7:0] mem_byte(input logic [63:0] addr);
    return memory.exists(addr) ? memory[addr] : 8'h00;
  endfunction

  task automatic put_field(input logic [63:0] addr, input logic [255:0] value);
    for (int i = 0; i < 32; i++) memory[addr+i] = value[8*(31-i)+:8];
  endtask

  function automatic logic [255:0] get_field(input logic [63:0] addr);
    logic [255:0] value;
    for (int i = 0; i < 32; i++) value[8*(31-i)+:8] = mem_byte(addr + i);
    return value;
  endfunction

  // AXI SLAVE MODEL, READS AND WRITES IN ORDER
  typedef struct {
    logic [AXI_ID_BITS-1:0] id;
    logic [63:0] addr;
    int beats;
  } burst_t;

  burst_t ar_queue[$];
  burst_t aw_queue[$];
  logic [AXI_ID_BITS-1:0] b_queue[$];
  int r_beat = 0;
  int w_beat = 0;

  assign m_axi_arready = rst_n;
  assign m_axi_awready = rst_n;
  assign m_axi_wready  = rst_n && (aw_queue.size() > 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rvalid <= 1'b0;
      m_axi_bvalid <= 1'b0;
      ar_queue.delete();
      aw_queue.delete();
      b_queue.delete();
      r_beat = 0;
      w_beat = 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t b;
        b.id = m_axi_arid;
        b.addr = m_axi_araddr;
        b.beats = int'(m_axi_arlen) + 1;
        ar_queue.push_back(b);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t b;
        b.id = m_axi_awid;
        b.addr = m_axi_awaddr;
        b.beats = int'(m_axi_awlen) + 1;
        aw_queue.push_back(b);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        for (int i = 0; i < 16; i++)
        if (m_axi_wstrb[i]) memory[aw_queue[0].addr+16*w_beat+i] = m_axi_wdata[8*i+:8];
        w_beat++;
        if (w_beat == aw_queue[0].beats) begin
          b_queue.push_back(aw_queue[0].id);
          void'(aw_queue.pop_front());
          w_beat = 0;
        end
      end

      if (m_axi_rvalid && m_axi_rready) m_axi_rvalid <= 1'b0;
      if ((!m_axi_rvalid || m_axi_rready) && ar_queue.size() > 0) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= ar_queue[0].id;
        m_axi_rresp <= AXI_RESP_OKAY;
        for (int i = 0; i < 16; i++)
        m_axi_rdata[8*i+:8] <= mem_byte(ar_queue[0].addr + 16 * r_beat + i);
        m_axi_rlast <= (r_beat == ar_queue[0].beats - 1);
        r_beat++;
        if (r_beat == ar_queue[0].beats) begin
          void'(ar_queue.pop_front());
          r_beat = 0;
        end
      end

      if (m_axi_bvalid && m_axi_bready) m_axi_bvalid <= 1'b0;
      if ((!m_axi_bvalid || m_axi_bready) && b_queue.size() > 0) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= b_queue.pop_front();
        m_axi_bresp <= AXI_RESP_OKAY;
      end
    end
  end

  // STAGING WRITES SEEN AT ENGINE 0
  logic [63:0] staged[NUM_CTX][CTX_WORDS];

  always @(posedge clk) begin
    if (rst_n && u_dut.eng[0].st_wr_valid) begin
      for (int k = 0; k < CTX_BANKS; k++)
      if (u_dut.eng[0].st_wr_mask[k])
        staged[u_dut.eng[0].st_wr_ctx][u_dut.eng[0].st_wr_addr+k] = u_dut.eng[0].st_wr_data[k];
    end
  end

  function automatic logic staged_as_expected(input logic [255:0] e, input logic [255:0] d);
    logic ok;
    ok = 1'b1;
    for (int w = 0; w < 4; w++) begin
      if (staged[0][EC_IN_BASE+w] != e[64*w+:64]) ok = 1'b0;
      if (staged[0][EC_KEY_BASE+w] != d[64*w+:64]) ok = 1'b0;
    end
    for (int w = 0; w < 6; w++) if (staged[0][EC_ENT_BASE+w] != entropy_word(w)) ok = 1'b0;
    return ok;
  endfunction

  // REGISTER ACCESS, DRIVEN AT THE FALLING EDGE
  task automatic reg_write(input logic [AXIL_ADDR_BITS-1:0] addr, input logic [31:0] data);
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    s_axil_bready  = 1'b1;
    while (s_axil_awvalid || s_axil_wvalid) begin
      logic aw_done;
      logic w_done;
      aw_done = s_axil_awready;
      w_done  = s_axil_wready;
      @(negedge clk);
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
    end
    while (!s_axil_bvalid) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic reg_read(input logic [AXIL_ADDR_BITS-1:0] addr, output logic [31:0] data);
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    s_axil_rready  = 1'b1;
    while (!s_axil_arready) @(negedge clk);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    data = s_axil_rdata;
    @(negedge clk);
  endtask

  // QUEUE 0 OF THE PF
  int sq_tail = 0;
  int cq_head = 0;

  task automatic post(input desc_t desc);
    for (int i = 0; i < DESC_BYTES; i++) memory[SQ_BASE+64*sq_tail+i] = desc[8*i+:8];
    sq_tail = (sq_tail + 1) % (1 << LOG2_RING);
    reg_write(18'h0014, 32'(sq_tail));
  endtask

  task automatic take_completion(output cpl_t cpl, output logic timed_out);
    longint start;
    start = cycle;
    timed_out = 1'b0;
    forever begin
      for (int i = 0; i < CPL_BYTES; i++) cpl[8*i+:8] = mem_byte(CQ_BASE + 16 * cq_head + i);
      if (cpl.phase == 1'b1) break;
      if (cycle - start > TIMEOUT) begin
        timed_out = 1'b1;
        return;
      end
      repeat (16) @(posedge clk);
    end
    cq_head++;
    reg_write(18'h0018, 32'(cq_head));
  endtask

  // VERDICTS
  task automatic verdict(input string name, input logic ok, input string reason);
    if (ok) $display("TEST %s PASS", name);
    else $display("TEST %s FAIL %s", name, reason);
  endtask

  task automatic run_job(input string name, input desc_t desc, input status_e want,
                         output logic ok);
    cpl_t cpl;
    logic timed_out;
    post(desc);
    take_completion(cpl, timed_out);
    ok = !timed_out && (cpl.status == 8'(want)) && (cpl.tag == desc.tag);
    verdict(name, ok, timed_out ? "no completion" : $sformatf(
            "status %02x tag %08x, expected %02x tag %08x", cpl.status, cpl.tag, want, desc.tag));
  endtask

  localparam logic [255:0] D_KEY = 256'hC9AFA9D845BA75166B5C215767B1D6934E50C3DB36E89B127B8A622B120F6721;
  localparam logic [255:0] E_MSG = 256'hAF2BDBE1AA9B6EC1E2ADE1D694F41FC71A831D0268E9891562113D8A62ADD1BF;

  initial begin
    logic [31:0] status;
    logic ok;
    desc_t d;
    longint start;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_rready  = 1'b0;
    repeat (5) @(negedge clk);
    rst_n  = 1'b1;

    // SCRUB, THEN ONE QUEUE
    start  = cycle;
    status = '0;
    while (!status[0] && cycle - start < 5000) reg_read(18'h0F04, status);
    $display("MEASURE pke_ready_after_reset_cycles %0d", cycle - start);
    verdict("pke_smoke_ready", status[0] && (cycle - start <= 1100), $sformatf(
            "READY after %0d cycles", cycle - start));
    reg_write(18'h0000, SQ_BASE[31:0]);
    reg_write(18'h0004, SQ_BASE[63:32]);
    reg_write(18'h0008, CQ_BASE[31:0]);
    reg_write(18'h000C, CQ_BASE[63:32]);
    reg_write(18'h0010, 32'h0000_0100 | LOG2_RING);

    put_field(OPERAND_BASE, E_MSG);
    put_field(OPERAND_BASE + 32, D_KEY);

    // DECODE ERROR
    d = '0;
    d.opcode = 8'h00;
    d.tag = 32'h0000_0101;
    run_job("pke_smoke_invalid_opcode", d, STS_INVALID_OPCODE, ok);

    // NOT SUPPORTED
    d = '0;
    d.opcode = 8'(OP_ECDSA_VERIFY);
    d.size = 8'(SZ_P256);
    d.tag = 32'h0000_0102;
    d.in_len = 160;
    run_job("pke_smoke_not_supported", d, STS_NOT_SUPPORTED, ok);

    // KEY_LOAD OF A P-256 KEY
    d = '0;
    d.opcode = 8'(OP_KEY_LOAD);
    d.size = 8'(SZ_P256);
    d.slot = 5'd4;
    d.tag = 32'h0000_0103;
    d.in_addr = OPERAND_BASE + 32;
    d.in_len = 32;
    d.owner_mask = 64'h1;
    run_job("pke_smoke_key_load", d, STS_SUCCESS, ok);
    reg_read(18'h0A80 + 4 * 4, status);
    verdict("pke_smoke_slot_status", status[0] && status[7:4] == 4'd1, $sformatf(
            "SLOT_STATUS[4] = %08x", status));

    // P-256 SIGN, KEY FROM THE SLOT
    begin
      bit [319:0] seed;
      bit [255:0] r;
      bit [255:0] s;
      int r_ok;
      d = '0;
      d.opcode = 8'(OP_ECDSA_SIGN);
      d.size = 8'(SZ_P256);
      d.key_in_slot = 1'b1;
      d.slot = 5'd4;
      d.tag = 32'h0000_0104;
      d.in_addr = OPERAND_BASE;
      d.in_len = 32;
      d.out_addr = RESULT_BASE;
      d.out_len = 64;
      for (int k = 0; k < 5; k++) seed[64*k+:64] = entropy_word(k);
      r_ok = tb_p256_sign(E_MSG, D_KEY, seed, r, s);
      for (int w = 0; w < CTX_WORDS; w++) staged[0][w] = '0;
      run_job("pke_smoke_sign_status", d, STS_SUCCESS, ok);
      verdict("pke_smoke_sign_staging", staged_as_expected(E_MSG, D_KEY),
              "engine 0 context 0 did not receive e, the slot key and w0..w5 in word order");
      verdict(
          "pke_smoke_sign_result", ok && r_ok != 0 && get_field(RESULT_BASE) == r && get_field(
          RESULT_BASE + 32) == s, $sformatf(
          "r %h s %h, expected r %h s %h", get_field(RESULT_BASE), get_field(RESULT_BASE + 32), r, s
          ));
    end
    $finish;
  end

endmodule
