// Top-level testbench of msl_pke_rot
`timescale 1ns / 100ps
module msl_rot_tb_top;
  import msl_pkg::*;
  import msl_rot_pkg::*;
  import msl_rot_tb_pkg::*;

  localparam time HALF_PERIOD = 5ns;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int JOB_LIMIT = 200_000;
  localparam int LOAD_LIMIT = 1_000_000;
  localparam int FUSE_LATENCY = 3;
  localparam int KEY_WORD_BASE = 64;  // fuse word of slot 0's key material
  localparam int SIGN_CYCLES_TARGET = 60_000;
  localparam int WINDOW_BYTES = 4096;
  localparam int P521_BYTES = 66;
  localparam int P521_WORD_A = 200;  // fuse words of the P-521 key material
  localparam int P521_WORD_B = 220;

  // WINDOW LAYOUT OF THE TESTS
  localparam int IN_ADDR = 'h100;
  localparam int OUT_ADDR = 'h200;
  localparam int IN_ADDR_ODD = 'h305;
  localparam int OUT_ADDR_ODD = 'h40B;
  localparam int VERIFY_ADDRS[7] = '{'hF80, 'hF9B, 'hFA0, 'hFC0, 'hFC4, 'hFE0, 'hFE5};

  logic clk = 1'b0;
  always #(HALF_PERIOD) clk = !clk;

  // DUT PORTS
  logic                          rst_n = 1'b0;
  logic                          s_axil_awvalid = 1'b0;
  logic                          s_axil_awready;
  logic [ROT_AXIL_ADDR_BITS-1:0] s_axil_awaddr = '0;
  logic                          s_axil_wvalid = 1'b0;
  logic                          s_axil_wready;
  logic [                  31:0] s_axil_wdata = '0;
  logic [                   3:0] s_axil_wstrb = '0;
  logic                          s_axil_bvalid;
  logic                          s_axil_bready = 1'b0;
  logic [                   1:0] s_axil_bresp;
  logic                          s_axil_arvalid = 1'b0;
  logic                          s_axil_arready;
  logic [ROT_AXIL_ADDR_BITS-1:0] s_axil_araddr = '0;
  logic                          s_axil_rvalid;
  logic                          s_axil_rready = 1'b0;
  logic [                  31:0] s_axil_rdata;
  logic [                   1:0] s_axil_rresp;
  logic                          fuse_req_valid;
  logic                          fuse_req_ready = 1'b0;
  logic [    FUSE_ADDR_BITS-1:0] fuse_req_addr;
  logic                          fuse_rsp_valid = 1'b0;
  logic [                  63:0] fuse_rsp_data = '0;
  logic                          fuse_rsp_err = 1'b0;
  logic                          irq;
  logic                          entropy_valid = 1'b0;
  logic                          entropy_ready;
  logic [                  63:0] entropy_data = '0;
  logic                          tamper = 1'b0;

  msl_pke_rot dut (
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
      .fuse_req_valid(fuse_req_valid),
      .fuse_req_ready(fuse_req_ready),
      .fuse_req_addr (fuse_req_addr),
      .fuse_rsp_valid(fuse_rsp_valid),
      .fuse_rsp_data (fuse_rsp_data),
      .fuse_rsp_err  (fuse_rsp_err),
      .irq           (irq),
      .entropy_valid (entropy_valid),
      .entropy_ready (entropy_ready),
      .entropy_data  (entropy_data),
      .tamper        (tamper)
  );

  // CYCLE COUNT AND WATCHDOG
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    msl_tb_report::cycle = cycle;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("TEST rot_watchdog FAIL no end after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // FUSE MODEL
  // Word-addressed contents, a set of words that answer with an error, and a
  // fixed response latency. Ready is low one cycle in three, and low for a
  // set number of cycles from the response of a word named in fuse_stall_after.
  bit     [63:0] fuse_mem        [int];
  bit            fuse_bad        [int];
  int            fuse_stall_after[int];  // word address to cycles of ready low
  int            fuse_reads      [$];
  int            fuse_wait = 0;
  bit            fuse_busy = 0;
  int            fuse_addr_q = 0;
  longint        fuse_stall_start = 0;
  longint        fuse_stall_end = 0;
  bit            fuse_ready_steady = 0;  // ready high in every cycle outside a stall

  always @(posedge clk) begin
    fuse_rsp_valid <= 1'b0;
    fuse_req_ready <= !(cycle >= fuse_stall_start && cycle < fuse_stall_end) &&
        (fuse_ready_steady || (cycle % 3) != 0);
    if (!rst_n) begin
      fuse_busy <= 0;
    end else begin
      if (fuse_busy) begin
        if (fuse_wait == 0) begin
          fuse_rsp_valid <= 1'b1;
          fuse_rsp_data  <= fuse_mem.exists(fuse_addr_q) ? fuse_mem[fuse_addr_q] : 64'h0;
          fuse_rsp_err   <= fuse_bad.exists(fuse_addr_q);
          fuse_busy      <= 0;
        end else begin
          fuse_wait <= fuse_wait - 1;
        end
      end
      if (fuse_req_valid && fuse_req_ready) begin
        if (fuse_busy) msl_tb_report::error("fuse request while one is outstanding");
        fuse_busy   <= 1;
        fuse_wait   <= FUSE_LATENCY - 1;
        fuse_addr_q <= int'(fuse_req_addr);
        fuse_reads.push_back(int'(fuse_req_addr));

        // ready falls in the cycle of the response
        if (fuse_stall_after.exists(int'(fuse_req_addr))) begin
          fuse_stall_start <= cycle + FUSE_LATENCY;
          fuse_stall_end   <= cycle + FUSE_LATENCY + fuse_stall_after[int'(fuse_req_addr)];
        end
      end
    end
  end

  // ENTROPY MODEL
  // Words come from a fixed generator, and the words the dispatcher takes are
  // recorded so each sign can be recomputed from its own six words.
  msl_tb_rng        ent_rng = new(64'h5EED_0001);
  bit        [63:0] ent_taken                    [$];
  bit               entropy_stopped = 0;
  bit               entropy_through_reset = 0;  // valid stays high while rst_n is low

  always @(posedge clk) begin
    if (entropy_stopped || (!rst_n && !entropy_through_reset)) begin
      entropy_valid <= 1'b0;
    end else begin
      entropy_valid <= 1'b1;
      if (!entropy_valid || entropy_ready) entropy_data <= ent_rng.next();
    end
    if (rst_n && dut.entropy_stream.valid && dut.entropy_stream.ready)
      ent_taken.push_back(dut.entropy_stream.data);
  end

  // PORT MONITORS
  // Sampled at the rising edge, where the block samples its inputs. While
  // rst_n is low every ready output, both register response valids,
  // fuse_req_valid and irq must be low, which also rules out a handshake. A
  // held valid must stay high with its payload until ready.
  int                      reset_port_errors = 0;
  int                      hold_errors = 0;
  bit                      last_rst_n = 0;
  bit                      fuse_waiting = 0;
  bit [FUSE_ADDR_BITS-1:0] fuse_waiting_addr;
  bit                      read_waiting = 0;
  bit [              31:0] read_waiting_data;
  bit [               1:0] read_waiting_resp;
  bit                      write_waiting = 0;
  bit [               1:0] write_waiting_resp;

  function automatic void port_error(ref int count, input string msg);
    count++;
    if (count <= 20) $display("ERROR @%0d %s", cycle, msg);
  endfunction

  function automatic void reset_output_check(input string port, input bit value,
                                             input bit other_side);
    if (value)
      port_error(reset_port_errors, $sformatf(
                 "%s high with rst_n low%s", port, other_side ? ", a handshake" : ""));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_output_check("s_axil_awready", s_axil_awready, s_axil_awvalid);
      reset_output_check("s_axil_wready", s_axil_wready, s_axil_wvalid);
      reset_output_check("s_axil_arready", s_axil_arready, s_axil_arvalid);
      reset_output_check("s_axil_bvalid", s_axil_bvalid, s_axil_bready);
      reset_output_check("s_axil_rvalid", s_axil_rvalid, s_axil_rready);
      reset_output_check("fuse_req_valid", fuse_req_valid, fuse_req_ready);
      reset_output_check("entropy_ready", entropy_ready, entropy_valid);
      reset_output_check("irq", irq, 1'b0);
    end

    if (rst_n && last_rst_n) begin
      if (fuse_waiting && (!fuse_req_valid || fuse_req_addr != fuse_waiting_addr))
        port_error(hold_errors, $sformatf(
                   "fuse request of word %0d withdrawn before fuse_req_ready (valid %0d, word %0d)",
                   fuse_waiting_addr,
                   fuse_req_valid,
                   fuse_req_addr
                   ));
      if (read_waiting && (!s_axil_rvalid || s_axil_rdata != read_waiting_data ||
                           s_axil_rresp != read_waiting_resp))
        port_error(hold_errors, "register read response changed before s_axil_rready");
      if (write_waiting && (!s_axil_bvalid || s_axil_bresp != write_waiting_resp))
        port_error(hold_errors, "register write response changed before s_axil_bready");
    end

    last_rst_n         <= rst_n;
    fuse_waiting       <= fuse_req_valid && !fuse_req_ready;
    fuse_waiting_addr  <= fuse_req_addr;
    read_waiting       <= s_axil_rvalid && !s_axil_rready;
    read_waiting_data  <= s_axil_rdata;
    read_waiting_resp  <= s_axil_rresp;
    write_waiting      <= s_axil_bvalid && !s_axil_bready;
    write_waiting_resp <= s_axil_bresp;
  end

  // PORT EVENT EDGES
  // Edge numbers as the block samples its ports. A register write is applied
  // at the edge that raises s_axil_bvalid, and a completion two edges before
  // irq is first seen high (IRQ_STATUS, then irq one cycle later). A write
  // whose response is first seen at edge B therefore meets a completion first
  // seen on irq at edge I when B = I - 1.
  longint released_at = 0;  // first edge with rst_n high
  longint irq_rise = -1;
  longint bvalid_rise = -1;
  longint fuse_rsp_last = -1;
  longint header_taken[int];  // edge of the header request of each slot since reset
  bit irq_before = 0;
  bit bvalid_before = 0;

  always @(posedge clk) begin
    int word;
    word = int'(fuse_req_addr);
    if (irq && !irq_before) irq_rise = cycle;
    if (s_axil_bvalid && !bvalid_before) bvalid_rise = cycle;
    if (rst_n && fuse_rsp_valid) fuse_rsp_last = cycle;
    if (rst_n && fuse_req_valid && fuse_req_ready && word < NUM_SLOTS && !header_taken.exists(word))
      header_taken[word] = cycle;
    irq_before = irq;
    bvalid_before = s_axil_bvalid;
  end

  // KEY SEARCH
  // Every register read is searched for 8 consecutive bytes of a secret: a fuse
  // key, an inline key, an entropy word or a nonce. Eight bytes make a chance
  // match negligible (about 10^4 secret windows against 10^5 reads gives
  // 10^-10). A read gives 4 bytes, so it is joined with the word last read at
  // the address below and above it, and with the read just before it. Windows
  // with fewer than 12 or more than 52 one bits are not searched, since zero
  // and all-ones data hold them.
  localparam int KEY_WINDOW = 8;

  bit              secret_window[bit [63:0]];  // both byte orders
  bit       [31:0] read_word      [int];
  bit       [31:0] last_read;
  bit              have_last_read = 0;
  int              ar_addr        [$];
  byte unsigned    entropy_tail   [$];
  int              reads_searched = 0;
  int              key_hits = 0;

  function automatic void add_secret_bytes(input byte unsigned bytes[$]);
    /*verilator unroll_disable*/
    for (int i = 0; i + KEY_WINDOW <= bytes.size(); i++) begin
      bit [63:0] forward;
      bit [63:0] backward;
      int ones;
      /*verilator unroll_disable*/
      for (int k = 0; k < KEY_WINDOW; k++) forward[8*(KEY_WINDOW-1-k)+:8] = bytes[i+k];
      ones = $countones(forward);
      backward = {<<8{forward}};
      if (ones >= 12 && ones <= 52) begin
        secret_window[forward]  = 1;
        secret_window[backward] = 1;
      end
    end
  endfunction

  function automatic void add_secret(input bit [255:0] value);
    byte unsigned bytes[$];
    /*verilator unroll_disable*/
    for (int i = 31; i >= 0; i--) bytes.push_back(value[8*i+:8]);
    add_secret_bytes(bytes);
  endfunction

  // first and second in address order, bytes little-endian within each word
  function automatic void search_pair(input bit [31:0] first, input bit [31:0] second,
                                      input int addr);
    bit [63:0] window;
    /*verilator unroll_disable*/
    for (int k = 0; k < 4; k++) begin
      window[8*(7-k)+:8] = first[8*k+:8];
      window[8*(3-k)+:8] = second[8*k+:8];
    end
    if (secret_window.exists(window)) begin
      key_hits++;
      msl_tb_report::error($sformatf(
                           "register read at 0x%04x carries secret bytes %h", addr, window));
    end
  endfunction

  always @(posedge clk) begin
    int addr;
    byte unsigned bytes[$];
    if (!rst_n) begin
      ar_addr.delete();
      read_word.delete();
      have_last_read <= 0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) ar_addr.push_back(int'(s_axil_araddr) & ~3);
      if (s_axil_rvalid && s_axil_rready && ar_addr.size() > 0) begin
        addr = ar_addr.pop_front();
        reads_searched++;
        if (read_word.exists(addr - 4)) search_pair(read_word[addr-4], s_axil_rdata, addr);
        if (read_word.exists(addr + 4)) search_pair(s_axil_rdata, read_word[addr+4], addr);
        if (have_last_read) search_pair(last_read, s_axil_rdata, addr);
        read_word[addr] = s_axil_rdata;
        last_read <= s_axil_rdata;
        have_last_read <= 1;
      end
    end
    // The words of one job sit side by side in its context, so the taken
    // words are one secret stream
    if (rst_n && dut.entropy_stream.valid && dut.entropy_stream.ready) begin
      bytes = entropy_tail;
      for (int k = 0; k < 8; k++) bytes.push_back(dut.entropy_stream.data[8*k+:8]);
      add_secret_bytes(bytes);
      entropy_tail = bytes[bytes.size()-(KEY_WINDOW-1):$];
    end
  end

  // ENGINE RUN LENGTH
  longint eng_start_cycle = -1;
  bit     run_is_sign = 0;  // the job in flight is a P-256 sign
  longint eng_run_cycles                                        [$];
  bit     eng_run_ok                                            [$];

  always @(posedge clk) begin
    if (rst_n && dut.u_engine.eng.start) eng_start_cycle <= cycle;
    if (rst_n && dut.u_engine.eng.done && eng_start_cycle >= 0 && run_is_sign) begin
      eng_run_cycles.push_back(cycle - eng_start_cycle);
      eng_run_ok.push_back(dut.u_engine.eng.done_status == ENG_OK);
    end
  end

  // REGISTER PORT DRIVER
  // Valid is driven and ready is sampled at the falling edge, so every
  // handshake happens at the following rising edge. One process makes every
  // access and the tasks below only hand it over, so Verilator compiles the
  // driver once instead of inlining it at each of about 200 calls.
  int         access_addr;
  bit         access_write;
  bit  [31:0] access_data;
  bit  [ 3:0] access_strb;
  bit  [ 1:0] access_resp;
  int         accesses_asked = 0;
  int         accesses_done = 0;

  task automatic drive_write();
    bit aw_done = 0;
    bit w_done = 0;
    bit aw_now, w_now, b_now;
    int guard = 0;
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = ROT_AXIL_ADDR_BITS'(access_addr);
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = access_data;
    s_axil_wstrb   = access_strb;
    while (!(aw_done && w_done)) begin
      aw_now = s_axil_awvalid && s_axil_awready;
      w_now  = s_axil_wvalid && s_axil_wready;
      @(negedge clk);
      if (aw_now) begin
        aw_done = 1;
        s_axil_awvalid = 1'b0;
      end
      if (w_now) begin
        w_done = 1;
        s_axil_wvalid = 1'b0;
      end
      if (++guard > 1000) begin
        msl_tb_report::error($sformatf("write 0x%04x not accepted", access_addr));
        s_axil_awvalid = 1'b0;
        s_axil_wvalid  = 1'b0;
        return;
      end
    end
    s_axil_bready = 1'b1;
    do begin
      b_now = s_axil_bvalid;
      access_resp = s_axil_bresp;
      @(negedge clk);
      if (++guard > 2000) begin
        msl_tb_report::error($sformatf("write 0x%04x gets no response", access_addr));
        break;
      end
    end while (!b_now);
    s_axil_bready = 1'b0;
  endtask

  task automatic drive_read();
    bit ar_now, r_now;
    int guard = 0;
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = ROT_AXIL_ADDR_BITS'(access_addr);
    do begin
      ar_now = s_axil_arready;
      @(negedge clk);
      if (++guard > 1000) begin
        msl_tb_report::error($sformatf("read 0x%04x not accepted", access_addr));
        s_axil_arvalid = 1'b0;
        return;
      end
    end while (!ar_now);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    do begin
      r_now = s_axil_rvalid;
      access_data = s_axil_rdata;
      access_resp = s_axil_rresp;
      @(negedge clk);
      if (++guard > 2000) begin
        msl_tb_report::error($sformatf("read 0x%04x gets no response", access_addr));
        break;
      end
    end while (!r_now);
    s_axil_rready = 1'b0;
  endtask

  initial begin
    forever begin
      wait (accesses_asked != accesses_done);
      if (access_write) drive_write();
      else drive_read();
      accesses_done++;
    end
  end

  task automatic axil_write(input int addr, input bit [31:0] data, input bit [3:0] strb,
                            output bit [1:0] resp);
    access_addr = addr;
    access_write = 1'b1;
    access_data = data;
    access_strb = strb;
    access_resp = 2'b00;
    accesses_asked++;
    wait (accesses_done == accesses_asked);
    resp = access_resp;
  endtask

  task automatic axil_read(input int addr, output bit [31:0] data, output bit [1:0] resp);
    access_addr = addr;
    access_write = 1'b0;
    access_data = '0;
    access_resp = 2'b00;
    accesses_asked++;
    wait (accesses_done == accesses_asked);
    data = access_data;
    resp = access_resp;
  endtask

  task automatic reg_write(input int addr, input bit [31:0] data, input bit [1:0] want = 2'b00);
    bit [1:0] resp;
    axil_write(addr, data, 4'hF, resp);
    if (resp !== want)
      msl_tb_report::error($sformatf("write 0x%04x: response %0d, expected %0d", addr, resp, want));
  endtask

  task automatic reg_read(input int addr, output bit [31:0] data);
    bit [1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== 2'b00) msl_tb_report::error($sformatf("read 0x%04x: response %0d", addr, resp));
  endtask

  // WINDOW ACCESS
  // Bytes go in with byte strobes, so fields at any byte offset are placed
  // without touching their neighbours.
  task automatic window_put(input int addr, input byte unsigned bytes[$], input bit [1:0] want = 0);
    int a = addr;
    int i = 0;
    while (i < bytes.size()) begin
      bit [31:0] data = '0;
      bit [ 3:0] strb = '0;
      bit [ 1:0] resp;
      int        word = a & ~3;
      while (i < bytes.size() && (a & ~3) == word) begin
        data[(a&3)*8+:8] = bytes[i];
        strb[a&3] = 1'b1;
        a++;
        i++;
      end
      axil_write(32'h1000 + word, data, strb, resp);
      if (resp !== want)
        msl_tb_report::error($sformatf(
                             "window write 0x%03x: response %0d, expected %0d", word, resp, want));
    end
  endtask

  task automatic window_get(input int addr, input int count, output byte unsigned bytes[$]);
    bit [31:0] data;
    bytes.delete();
    /*verilator unroll_disable*/
    for (int a = addr; a < addr + count; a++) begin
      if (a == addr || (a & 3) == 0) reg_read(32'h1000 + (a & ~3), data);
      bytes.push_back(data[(a&3)*8+:8]);
    end
  endtask

  function automatic void be_bytes(input bit [255:0] value, ref byte unsigned bytes[$]);
    /*verilator unroll_disable*/
    for (int i = 0; i < 32; i++) bytes.push_back(value[255-8*i-:8]);
  endfunction

  function automatic bit [255:0] be_value(input byte unsigned bytes[$], input int from);
    bit [255:0] value = '0;
    /*verilator unroll_disable*/
    for (int i = 0; i < 32; i++) value[255-8*i-:8] = bytes[from+i];
    return value;
  endfunction

  // RESET
  // The register port is read in the first cycle after reset: the read is
  // presented with the rising reset and must be taken at the first edge.
  // With after_edge the reset falls just after a rising edge, as from the
  // chip's reset synchronizer, and a request and both response readies wait
  // on the register port for the first two cycles of it. With read_all every
  // register is read before the first write.
  task automatic reset_block(input string name, input bit after_edge = 0, input bit read_all = 0);
    bit [31:0] data;
    bit [ 1:0] resp;
    bit        first_ready;
    if (after_edge) begin
      @(posedge clk);
      #1ns;
      rst_n          = 1'b0;
      tamper         = 1'b0;
      s_axil_arvalid = 1'b1;
      s_axil_araddr  = ROT_AXIL_ADDR_BITS'(32'h044);
      s_axil_awvalid = 1'b1;
      s_axil_awaddr  = ROT_AXIL_ADDR_BITS'(32'h048);
      s_axil_wvalid  = 1'b1;
      s_axil_wdata   = 32'h0;
      s_axil_wstrb   = 4'hF;
      s_axil_rready  = 1'b1;
      s_axil_bready  = 1'b1;
      repeat (2) @(negedge clk);
      s_axil_arvalid = 1'b0;
      s_axil_awvalid = 1'b0;
      s_axil_wvalid  = 1'b0;
      s_axil_rready  = 1'b0;
      s_axil_bready  = 1'b0;
      repeat (3) @(negedge clk);
    end else begin
      @(negedge clk);
      rst_n  = 1'b0;
      tamper = 1'b0;
      repeat (5) @(negedge clk);
    end
    ent_taken.delete();
    header_taken.delete();
    rst_n = 1'b1;
    released_at = cycle;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = ROT_AXIL_ADDR_BITS'(32'hF00);
    #1;
    first_ready = s_axil_arready;
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    if (!first_ready)
      msl_tb_report::error($sformatf("%s: register read not taken in the first cycle", name));
    s_axil_rready = 1'b1;
    do begin
      data = s_axil_rdata;
      resp = s_axil_rresp;
      first_ready = s_axil_rvalid;
      @(negedge clk);
    end while (!first_ready);
    s_axil_rready = 1'b0;
    if (data != ROT_BLOCK_ID || resp != 0)
      msl_tb_report::error($sformatf(
                           "%s: first-cycle BLOCK_ID read 0x%08x resp %0d", name, data, resp));
    if (read_all) reset_values_check(name);
    // a descriptor write and a status read right after
    reg_write(32'h004, 32'hA5A5_0001);
    reg_read(32'h004, data);
    if (data != 32'hA5A5_0001)
      msl_tb_report::error($sformatf("%s: DESC[1] reads 0x%08x", name, data));
    reg_read(32'h044, data);
    if (data[0] || data[1])
      msl_tb_report::error($sformatf("%s: STATUS 0x%08x after reset", name, data));
  endtask

  task automatic wait_ready(input string name);
    bit [31:0] data;
    int polls = 0;
    do begin
      repeat (200) @(negedge clk);
      reg_read(32'h044, data);
      polls++;
    end while (!data[2] && polls * 200 < LOAD_LIMIT);
    if (!data[2]) msl_tb_report::error($sformatf("%s: READY not set after fuse loading", name));
  endtask

  // FUSE IMAGES
  function automatic void fuse_clear();
    fuse_mem.delete();
    fuse_bad.delete();
    fuse_stall_after.delete();
  endfunction

  // Key material is a big-endian byte string from the first byte of key_word
  function automatic void fuse_image(input int slot, input bit [7:0] size, input int key_word,
                                     input byte unsigned material[$]);
    add_secret_bytes(material);
    fuse_mem[slot] = {1'b1, 15'h0, 16'(key_word), 16'(material.size()), 8'h0, size};
    /*verilator unroll_disable*/
    for (int w = 0; 8 * w < material.size(); w++) begin
      bit [63:0] word = '0;
      /*verilator unroll_disable*/
      for (int lane = 0; lane < 8 && 8 * w + lane < material.size(); lane++)
        word[8*lane+:8] = material[8*w+lane];
      fuse_mem[key_word+w] = word;
    end
  endfunction

  function automatic void fuse_key(input int slot, input bit [255:0] d);
    int key_word = KEY_WORD_BASE + 8 * slot;
    add_secret(d);
    fuse_mem[slot] = {1'b1, 15'h0, 16'(key_word), 16'd32, 8'h0, 8'h00};
    /*verilator unroll_disable*/
    for (int w = 0; w < 4; w++) begin
      bit [63:0] word = '0;
      /*verilator unroll_disable*/
      for (int lane = 0; lane < 8; lane++) word[lane*8+:8] = d[255-8*(8*w+lane)-:8];
      fuse_mem[key_word+w] = word;
    end
  endfunction

  // JOBS
  msl_tb_model model = new();
  msl_tb_rng rng = new(64'h0000_0000_0000_0007);
  int signature_file;
  string signature_path;

  function automatic desc_t make_desc(input bit [7:0] opcode, input bit [7:0] size,
                                      input bit key_in_slot, input int slot, input int tag,
                                      input bit [63:0] in_addr, input int in_len,
                                      input bit [63:0] out_addr, input int out_len);
    desc_t desc = '0;
    desc.opcode = opcode;
    desc.size = size;
    desc.key_in_slot = key_in_slot;
    desc.slot = slot_t'(slot);
    desc.tag = 32'(tag);
    desc.in_addr = in_addr;
    desc.in_len = 32'(in_len);
    desc.out_addr = out_addr;
    desc.out_len = 32'(out_len);
    return desc;
  endfunction

  task automatic write_desc(input desc_t desc);
    bit [DESC_BITS-1:0] bits = desc;
    /*verilator unroll_disable*/
    for (int i = 0; i < 16; i++) reg_write(4 * i, bits[32*i+:32]);
  endtask

  task automatic ring(input bit [1:0] want = 0);
    reg_write(32'h040, 32'h1, want);
  endtask

  task automatic wait_done(input string name, output bit [7:0] status);
    bit [31:0] data;
    int waited = 0;
    do begin
      repeat (100) @(negedge clk);
      waited += 100;
      reg_read(32'h044, data);
    end while (!data[1] && waited < JOB_LIMIT);
    if (!data[1] || data[0])
      msl_tb_report::error($sformatf("%s: no completion, STATUS 0x%08x", name, data));
    reg_read(32'h054, data);
    status = data[7:0];
  endtask

  task automatic check_status(input string name, input bit [7:0] got, input bit [7:0] want);
    if (got != want)
      msl_tb_report::error(
          $sformatf(
          "%s: status %s, expected %s", name, status_name(int'(got)), status_name(int'(want))));
  endtask

  string pending_name;
  desc_t pending_desc;
  bit [255:0] pending_e;
  bit [255:0] pending_d;

  // One P-256 sign with the expected outcome from the model and, on
  // success, the signature from OpenSSL.
  task automatic sign(input string name, input bit key_in_slot, input int slot, input bit [255:0] d,
                      input int in_addr, input int out_addr, input bit wait_end = 1);
    desc_t desc;
    byte unsigned in_bytes[$];
    byte unsigned zeros[$];
    bit [255:0] e = rng.wide256();
    bit [255:0] key;
    run_is_sign = 1;
    desc = make_desc(
        8'h01,
        8'h00,
        key_in_slot,
        slot,
        32'h51_0000 + slot,
        in_addr,
        key_in_slot ? 32 : 64,
        out_addr,
        64
    );
    be_bytes(e, in_bytes);
    if (!key_in_slot) be_bytes(d, in_bytes);
    if (!key_in_slot) add_secret(d);
    window_put(in_addr, in_bytes);
    zeros.delete();
    repeat (64) zeros.push_back(8'h00);
    window_put(out_addr, zeros);
    write_desc(desc);
    ent_taken.delete();
    ring();
    if (wait_end) finish_sign(name, desc, e, key_in_slot ? model.slot_key[slot] : d);
    else pending_name = name;
    pending_desc = desc;
    pending_e = e;
    pending_d = key_in_slot ? model.slot_key[slot] : d;
  endtask

  task automatic finish_sign(input string name, input desc_t desc, input bit [255:0] e,
                             input bit [255:0] d);
    bit [7:0] status;
    bit [7:0] want;
    bit [31:0] tag;
    byte unsigned out_bytes[$];
    want = model.decode(desc, int'(BUS_FUNC));
    if (want == 8'h00) want = model.staging(d, !desc.key_in_slot);
    wait_done(name, status);
    if (ent_taken.size() >= 5) begin
      msl_ossl_pkg::p256_seed_t taken;
      bit [255:0] nonce;
      /*verilator unroll_disable*/
      for (int i = 0; i < 5; i++) taken[i] = ent_taken[i];
      if (msl_ossl_pkg::p256_nonce(taken, nonce) == 0) add_secret(nonce);
    end
    check_status(name, status, want);
    reg_read(32'h050, tag);
    if (tag != desc.tag) msl_tb_report::error($sformatf("%s: CPL_TAG 0x%08x", name, tag));
    window_get(int'(desc.out_addr), 64, out_bytes);
    if (status == 8'h00 && want == 8'h00) begin
      bit [255:0] r, s, k, want_r, want_s, qx, qy;
      msl_ossl_pkg::p256_seed_t seed;
      if (ent_taken.size() != 6)
        msl_tb_report::error($sformatf(
                             "%s: job took %0d entropy words, expected 6", name, ent_taken.size()));
      /*verilator unroll_disable*/
      for (int i = 0; i < 5; i++) seed[i] = ent_taken[i];
      void'(msl_ossl_pkg::p256_nonce(seed, k));
      void'(msl_ossl_pkg::p256_sign(d, e, k, want_r, want_s));
      r = be_value(out_bytes, 0);
      s = be_value(out_bytes, 32);
      if (r != want_r || s != want_s)
        msl_tb_report::error($sformatf("%s: signature differs from OpenSSL", name));
      void'(msl_ossl_pkg::p256_pubkey(d, qx, qy));
      $fdisplay(signature_file, "%064x %064x %064x %064x %064x", qx, qy, e, r, s);
    end else begin
      foreach (out_bytes[i]) begin
        if (out_bytes[i] != 0) begin
          msl_tb_report::error(
              $sformatf("%s: result bytes written on status %s", name, status_name(int'(status))));
          break;
        end
      end
    end
  endtask

  // A job that does not sign: its status comes from the model's decode
  // A pair that passes decode runs on the all-zero input area, and its staging
  // or program gives the status the caller names
  task automatic other_job(input string name, input desc_t desc,
                           input bit [7:0] run_status = 8'h00);
    bit [7:0] status;
    bit [7:0] want;
    run_is_sign = 0;
    want = model.decode(desc, int'(BUS_FUNC));
    if (want == 8'h00) want = run_status;
    write_desc(desc);
    ring();
    wait_done(name, status);
    check_status(name, status, want);
  endtask

  // VERDICTS
  // A section that names the monitors also fails on their findings in it
  int section_errors;
  int section_monitor_errors;
  string section_name;

  function automatic void section(input string name);
    section_name = name;
    section_errors = msl_tb_report::errors;
    section_monitor_errors = reset_port_errors + hold_errors;
  endfunction

  function automatic void verdict(input bit with_monitors = 0);
    int found = msl_tb_report::errors - section_errors;
    if (with_monitors) found += reset_port_errors + hold_errors - section_monitor_errors;
    if (found == 0) $display("TEST rot_%s PASS", section_name);
    else $display("TEST rot_%s FAIL %0d errors", section_name, found);
  endfunction

  // SLOT STATUS
  task automatic check_slot(input string name, input int slot, input bit valid,
                            input load_result_e result, input bit [7:0] code);
    bit [31:0] data;
    reg_read(32'h080 + 4 * slot, data);
    if (data[0] != valid || data[9:8] != result || (result == LOAD_REFUSED && data[23:16] != code))
      msl_tb_report::error($sformatf(
                           "%s: SLOT_STATUS[%0d] 0x%08x, expected valid %0d load %0d status 0x%02x",
                           name,
                           slot,
                           data,
                           valid,
                           result,
                           code
                           ));
  endtask

  // RESULT FIELD ACROSS THE WINDOW END
  // The bytes from the result buffer to the window end, and the first 64
  // bytes in case a write wraps, hold a pattern before the job. The first
  // field lies inside the window and may be written whole or left alone.
  task automatic fill_pattern(input int addr, input int count, output byte unsigned bytes[$]);
    bytes.delete();
    /*verilator unroll_disable*/
    for (int i = 0; i < count; i++) bytes.push_back(8'((addr + i) * 37 + 11));
    window_put(addr, bytes);
  endtask

  task automatic check_window_end(input string name, input int out_addr, input bit first_known,
                                  input bit [255:0] first, input byte unsigned tail_before[$],
                                  input byte unsigned head_before[$]);
    byte unsigned tail[$];
    byte unsigned head[$];
    byte unsigned want[$];
    bit whole = first_known;
    bit untouched = 1;
    window_get(out_addr, WINDOW_BYTES - out_addr, tail);
    window_get(0, 64, head);
    be_bytes(first, want);
    /*verilator unroll_disable*/
    for (int i = 0; i < 32; i++) begin
      if (tail[i] != tail_before[i]) untouched = 0;
      if (tail[i] != want[i]) whole = 0;
    end
    if (!untouched && !whole)
      msl_tb_report::error($sformatf("%s: the field inside the window is partly written", name));
    else if (untouched)
      msl_tb_report::info($sformatf("%s: the field inside the window is left alone", name));
    else msl_tb_report::info($sformatf("%s: the field inside the window is written", name));
    /*verilator unroll_disable*/
    for (int i = 32; i < tail.size(); i++) begin
      if (tail[i] != tail_before[i]) begin
        msl_tb_report::error($sformatf(
                             "%s: window byte 0x%03x of the field across the end is written",
                             name,
                             out_addr + i
                             ));
        break;
      end
    end
    if (head != head_before)
      msl_tb_report::error($sformatf("%s: a result write wrapped to the window start", name));
  endtask

  // Qx ends x bytes before the window end and Qy crosses it with x bytes inside
  task automatic keygen_across_end(input int x);
    int out_addr = WINDOW_BYTES - 32 - x;
    string name = $sformatf("EC_KEYGEN with OUT_ADDR 0x%03x", out_addr);
    bit [255:0] d = rng.wide256() % P256_N;
    bit [255:0] qx, qy;
    byte unsigned in_bytes[$];
    byte unsigned tail[$];
    byte unsigned head[$];
    bit [7:0] status;
    if (d == 0) d = 1;
    add_secret(d);
    be_bytes(d, in_bytes);
    window_put(IN_ADDR, in_bytes);
    fill_pattern(out_addr, WINDOW_BYTES - out_addr, tail);
    fill_pattern(0, 64, head);
    run_is_sign = 0;
    write_desc(make_desc(8'h03, 8'h00, 0, 0, 32'h3C_0000 + x, IN_ADDR, 32, out_addr, 64));
    ring();
    wait_done(name, status);
    check_status(name, status, 8'h09);
    void'(msl_ossl_pkg::p256_pubkey(d, qx, qy));
    check_window_end(name, out_addr, 1, qx, tail, head);
  endtask

  // r lies inside the window and s crosses its end with 32 - y bytes inside
  task automatic sign_across_end(input int y);
    int out_addr = WINDOW_BYTES - 64 + y;
    string name = $sformatf("ECDSA_SIGN with OUT_ADDR 0x%03x", out_addr);
    bit [255:0] e = rng.wide256();
    bit [255:0] d = rng.wide256() % P256_N;
    bit [255:0] k, r, s;
    bit known = 0;
    byte unsigned in_bytes[$];
    byte unsigned tail[$];
    byte unsigned head[$];
    bit [7:0] status;
    if (d == 0) d = 1;
    add_secret(d);
    be_bytes(e, in_bytes);
    be_bytes(d, in_bytes);
    window_put(IN_ADDR, in_bytes);
    fill_pattern(out_addr, WINDOW_BYTES - out_addr, tail);
    fill_pattern(0, 64, head);
    run_is_sign = 0;
    write_desc(make_desc(8'h01, 8'h00, 0, 0, 32'h3C_0100 + y, IN_ADDR, 64, out_addr, 64));
    ent_taken.delete();
    ring();
    wait_done(name, status);
    check_status(name, status, 8'h09);
    if (ent_taken.size() >= 5) begin
      msl_ossl_pkg::p256_seed_t seed;
      /*verilator unroll_disable*/
      for (int i = 0; i < 5; i++) seed[i] = ent_taken[i];
      if (msl_ossl_pkg::p256_nonce(seed, k) == 0) begin
        add_secret(k);
        known = msl_ossl_pkg::p256_sign(d, e, k, r, s) == 0;
      end
    end
    check_window_end(name, out_addr, known, r, tail, head);
  endtask

  // RESETS JUST AFTER AN EDGE
  // irq is high from a completion, and the entropy buffer has room because
  // the source stopped before a sign took its words. The source comes back
  // as the reset falls and holds its word through the reset.
  task automatic reset_irq_entropy(input bit [255:0] d);
    string name = "reset with irq high and entropy room";
    int waited = 0;
    reg_write(32'h048, 32'h1);
    other_job("completion before the reset", make_desc(
              8'h09, 8'h00, 0, 0, 32'h3D_0001, IN_ADDR, 64, OUT_ADDR, 64));
    repeat (3) @(negedge clk);
    entropy_stopped = 1;
    sign("sign with the entropy source stopped", 0, 0, d, IN_ADDR, OUT_ADDR, 0);
    while (!entropy_ready && waited < JOB_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!entropy_ready) msl_tb_report::error($sformatf("%s: entropy_ready never rose", name));
    if (!irq) msl_tb_report::error($sformatf("%s: irq low before the reset", name));
    entropy_stopped = 0;
    entropy_through_reset = 1;
    reset_block(name, 1);
    entropy_through_reset = 0;
    run_is_sign = 0;
    wait_ready(name);
  endtask

  // A register read and a register write each wait for their response ready
  task automatic reset_register_responses();
    string name = "reset with register responses waiting";
    bit ar_now, aw_now, w_now;
    int waited = 0;
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = ROT_AXIL_ADDR_BITS'(32'h044);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = ROT_AXIL_ADDR_BITS'(32'h048);
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = 32'h0;
    s_axil_wstrb   = 4'hF;
    while ((s_axil_arvalid || s_axil_awvalid || s_axil_wvalid) && waited < 100) begin
      ar_now = s_axil_arvalid && s_axil_arready;
      aw_now = s_axil_awvalid && s_axil_awready;
      w_now  = s_axil_wvalid && s_axil_wready;
      @(negedge clk);
      if (ar_now) s_axil_arvalid = 1'b0;
      if (aw_now) s_axil_awvalid = 1'b0;
      if (w_now) s_axil_wvalid = 1'b0;
      waited++;
    end
    while (!(s_axil_rvalid && s_axil_bvalid) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (!(s_axil_rvalid && s_axil_bvalid))
      msl_tb_report::error($sformatf(
                           "%s: rvalid %0d bvalid %0d before the reset",
                           name,
                           s_axil_rvalid,
                           s_axil_bvalid
                           ));
    s_axil_arvalid = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    repeat (3) @(negedge clk);
    reset_block(name, 1);
    wait_ready(name);
  endtask

  // The loader's first header request waits with fuse_req_ready low, and
  // ready rises as the reset falls
  task automatic reset_fuse_request();
    string name = "reset with a fuse request waiting";
    int waited = 0;
    fuse_stall_start = 0;
    fuse_stall_end   = LOAD_LIMIT + cycle + 100_000;
    reset_block(name);
    while (!fuse_req_valid && waited < LOAD_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!fuse_req_valid) msl_tb_report::error($sformatf("%s: no fuse request", name));
    fuse_stall_end = 0;
    fuse_ready_steady = 1;
    reset_block(name, 1);
    fuse_ready_steady = 0;
    wait_ready(name);
  endtask

  // FUSE REQUESTS THAT WAIT
  // Cycles in which a request waited through a stall of the fuse model
  int fuse_stall_waits = 0;

  always @(posedge clk)
    if (rst_n && fuse_req_valid && !fuse_req_ready && cycle > fuse_stall_start &&
        cycle <= fuse_stall_end)
      fuse_stall_waits++;

  // The response of word opens a stall of 200 cycles, and tamper is high for
  // 100 cycles of it while the next request waits
  task automatic tamper_while_waiting(input string name, input int word);
    int waited = 0;
    fuse_stall_after[word] = 200;
    reset_block(name);
    while (!(fuse_req_valid && !fuse_req_ready && cycle > fuse_stall_start &&
             cycle < fuse_stall_end) && waited < LOAD_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!(fuse_req_valid && !fuse_req_ready && cycle > fuse_stall_start && cycle < fuse_stall_end))
    begin
      msl_tb_report::error($sformatf("%s: no fuse request waited in the stall", name));
    end else begin
      msl_tb_report::info($sformatf("%s: request of word %0d waits", name, fuse_req_addr));
      repeat (20) @(negedge clk);
      tamper = 1'b1;
      repeat (100) @(negedge clk);
      tamper = 1'b0;
    end
    wait_ready(name);
  endtask

  // TAMPER OVER THE DECODE
  // An inline-key sign is rung and tamper rises n cycles after the doorbell's
  // write response, held DECODE_HOLD cycles. The job is in flight at every
  // such rise, so it must end TAMPER and leave its patterned result field
  // alone. The decoder's decide cycle is not visible at the ports, so n steps
  // by one cycle from 0 until DECODE_PAST_STAGE rises have come after the
  // stager's first operand read.
  localparam int DECODE_HOLD = 40;
  localparam int DECODE_PAST_STAGE = 8;
  localparam int DECODE_LAST = 200;

  task automatic tamper_over_decode();
    bit [255:0] e = rng.wide256();
    bit [255:0] d = rng.wide256() % P256_N;
    byte unsigned in_bytes[$];
    int past_stage = 0;
    int first_staged = -1;
    int rises = 0;
    longint from_cycle = cycle;
    section("tamper_over_decode");
    if (d == 0) d = 1;
    add_secret(d);
    be_bytes(e, in_bytes);
    be_bytes(d, in_bytes);
    window_put(IN_ADDR, in_bytes);
    run_is_sign = 0;

    /*verilator unroll_disable*/
    for (int n = 0; past_stage < DECODE_PAST_STAGE && n <= DECODE_LAST; n++) begin
      string name = $sformatf("sign with tamper %0d cycles after the doorbell", n);
      bit [31:0] tag = 32'h3F_0000 + 32'(n);
      byte unsigned pattern[$];
      byte unsigned result[$];
      bit staged = 0;
      bit [7:0] status;
      bit [31:0] data;
      fill_pattern(OUT_ADDR, 64, pattern);
      write_desc(make_desc(8'h01, 8'h00, 0, 0, tag, IN_ADDR, 64, OUT_ADDR, 64));
      ring();

      // a read presented at the edge that first samples tamper counts as staged
      repeat (n) begin
        staged |= dut.stage_rd.req_valid;
        @(negedge clk);
      end
      staged |= dut.stage_rd.req_valid;
      tamper = 1'b1;
      repeat (DECODE_HOLD) @(negedge clk);
      tamper = 1'b0;

      wait_done(name, status);
      check_status(name, status, 8'h0E);
      reg_read(32'h050, data);
      if (data != tag) msl_tb_report::error($sformatf("%s: CPL_TAG 0x%08x", name, data));
      window_get(OUT_ADDR, 64, result);
      if (result != pattern)
        msl_tb_report::error(
            $sformatf("%s: result field written on status %s", name, status_name(int'(status))));
      if (staged && first_staged < 0) first_staged = n;
      if (staged) past_stage++;
      rises++;
    end
    msl_tb_report::info($sformatf(
                        "tamper over the decode: %0d rises over %0d cycles, the first operand read by the rise from n = %0d",
                        rises,
                        cycle - from_cycle,
                        first_staged
                        ));
    if (past_stage < DECODE_PAST_STAGE)
      msl_tb_report::error($sformatf(
                           "tamper over the decode: no staging within %0d cycles", DECODE_LAST));
    verdict();
  endtask

  // REQUESTS THAT MEET
  // The test job is a P-256 sign with d = 0. It reads both operands from the
  // window, is refused INVALID_INPUT after staging and ends once its context
  // is cleared, about 150 cycles after its doorbell. Each sweep moves one
  // access a cycle at a time over the staging and over the job end.
  typedef enum int {
    MEET_WINDOW_WRITE,
    MEET_WINDOW_READ,
    MEET_DESC_WRITE,
    MEET_DOORBELL,
    MEET_IRQ_CLEAR
  } meet_e;

  localparam int MEET_STAGING = 24;  // cycles swept from the doorbell
  localparam int MEET_END_BEFORE = 16;  // cycles swept before the job end
  localparam int MEET_END_AFTER = 4;
  localparam int MEET_TAG = 32'h4D_0000;
  localparam int MEET_BYTE = IN_ADDR + 63;  // last byte of d
  localparam int MEET_WORD = IN_ADDR + 28;  // last four bytes of e

  bit [31:0] meet_operand;  // window word at MEET_WORD
  int        meet_at_edge;  // refused, or CPL kept, in the last cycle of the job
  int        meet_after;  // taken after the job

  task automatic meet_job(output desc_t desc);
    byte unsigned bytes[$];
    be_bytes(rng.wide256(), bytes);
    be_bytes(256'h0, bytes);
    window_put(IN_ADDR, bytes);
    meet_operand = {bytes[31], bytes[30], bytes[29], bytes[28]};
    desc = make_desc(8'h01, 8'h00, 0, 0, MEET_TAG, IN_ADDR, 64, OUT_ADDR, 64);
    write_desc(desc);
    reg_write(32'h048, 32'h1);
  endtask

  // Clears CPL so that irq rises at the next completion, then rings
  task automatic meet_ring();
    reg_write(32'h04C, 32'h1);
    @(negedge clk);
    irq_rise = -1;
    if (irq) msl_tb_report::error("irq still high after the clear");
    ring();
  endtask

  task automatic meet_wait_end(input string name, output bit ended);
    int waited = 0;
    while (irq_rise < 0 && waited < JOB_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    ended = irq_rise >= 0;
    if (!ended) msl_tb_report::error($sformatf("%s: no completion", name));
  endtask

  task automatic meet_point(input meet_e kind, input int delay);
    string         name = $sformatf("%s %0d cycles after the doorbell", kind.name(), delay);
    bit     [31:0] data;
    bit     [31:0] read_data;
    bit     [31:0] first_status;
    bit     [ 1:0] resp;
    bit            ended;
    bit            refused;
    bit            kept;
    longint        answered;
    int            polls = 0;

    meet_ring();
    idle(delay);
    case (kind)
      MEET_WINDOW_WRITE:
      axil_write(32'h1000 + (MEET_BYTE & ~3), 32'h5A << (8 * (MEET_BYTE & 3)),
                 4'b0001 << (MEET_BYTE & 3), resp);
      MEET_WINDOW_READ: axil_read(32'h1000 + MEET_WORD, read_data, resp);
      MEET_DESC_WRITE: axil_write(32'h004, MEET_TAG + 1, 4'hF, resp);
      MEET_DOORBELL: axil_write(32'h040, 32'h1, 4'hF, resp);
      default: axil_write(32'h04C, 32'h1, 4'hF, resp);
    endcase
    answered = bvalid_rise;
    meet_wait_end(name, ended);
    if (!ended) return;

    // A doorbell taken after the end starts the job again
    reg_read(32'h044, first_status);
    data = first_status;
    while (data[0] && polls < 1000) begin
      reg_read(32'h044, data);
      polls++;
    end
    if (data[1:0] != 2'b10) msl_tb_report::error($sformatf("%s: STATUS 0x%08x", name, data));
    reg_read(32'h054, data);
    check_status(name, data[7:0], 8'h07);
    reg_read(32'h050, data);
    if (data != MEET_TAG) msl_tb_report::error($sformatf("%s: CPL_TAG 0x%08x", name, data));

    refused = (resp == 2'b10);
    if (resp != 2'b00 && !(refused && kind != MEET_WINDOW_READ && kind != MEET_IRQ_CLEAR))
      msl_tb_report::error($sformatf("%s: response %0d", name, resp));

    case (kind)
      // Served at any time, and the operand is never written
      MEET_WINDOW_READ: begin
        if (read_data != meet_operand)
          msl_tb_report::error($sformatf("%s: window word reads 0x%08x", name, read_data));
      end

      MEET_IRQ_CLEAR: begin
        kept = answered <= irq_rise - 1;
        reg_read(32'h04C, data);
        if (data[0] != kept || irq != kept)
          msl_tb_report::error($sformatf(
                               "%s: IRQ_STATUS %0d irq %0d with the clear at edge %0d, completion %0d",
                               name,
                               data[0],
                               irq,
                               answered - 1,
                               irq_rise - 2
                               ));
        if (answered == irq_rise - 1) meet_at_edge++;
        else if (!kept) meet_after++;
      end

      default: begin
        // A taken window write is decided two edges before its response
        if (refused ? (answered > irq_rise - 1) :
            (kind == MEET_WINDOW_WRITE ? (answered < irq_rise) : (answered <= irq_rise - 1)))
          msl_tb_report::error($sformatf(
                               "%s: response %0d at edge %0d, completion at edge %0d",
                               name,
                               resp,
                               answered - 1,
                               irq_rise - 2
                               ));
        if (refused && answered == irq_rise - 1) meet_at_edge++;
        if (!refused) meet_after++;
        if (first_status[0] != (kind == MEET_DOORBELL && !refused))
          msl_tb_report::error($sformatf("%s: STATUS 0x%08x after the end", name, first_status));
        if (kind == MEET_WINDOW_WRITE) begin
          reg_read(32'h1000 + (MEET_BYTE & ~3), data);
          if (data[8*(MEET_BYTE&3)+:8] != (refused ? 8'h00 : 8'h5A))
            msl_tb_report::error($sformatf("%s: window byte 0x%08x", name, data));
          if (!refused)
            reg_write(32'h1000 + (MEET_BYTE & ~3), data & ~(32'hFF << (8 * (MEET_BYTE & 3))));
        end
        if (kind == MEET_DESC_WRITE) begin
          reg_read(32'h004, data);
          if (data != (refused ? MEET_TAG : MEET_TAG + 1))
            msl_tb_report::error($sformatf("%s: DESC[1] 0x%08x", name, data));
          if (!refused) reg_write(32'h004, MEET_TAG);
        end
      end
    endcase
  endtask

  // Idle cycles from a falling edge, in one wait
  task automatic idle(input longint cycles);
    #(2 * HALF_PERIOD * cycles);
  endtask

  task automatic meet_sweep(input meet_e kind);
    desc_t desc;
    bit ended;
    int length;
    int delays[$];
    meet_job(desc);
    meet_at_edge = 0;
    meet_after   = 0;
    meet_ring();
    meet_wait_end("job length", ended);
    length = int'(irq_rise - bvalid_rise);
    /*verilator unroll_disable*/
    for (int delay = 0; delay < MEET_STAGING; delay++) delays.push_back(delay);
    /*verilator unroll_disable*/
    for (int delay = length - MEET_END_BEFORE; delay < length + MEET_END_AFTER; delay++)
      delays.push_back(delay);
    foreach (delays[i]) meet_point(kind, delays[i]);
    msl_tb_report::info($sformatf(
                        "%s: %0d accesses in the last cycle of the job, %0d after it",
                        kind.name(),
                        meet_at_edge,
                        meet_after
                        ));
    if (kind != MEET_WINDOW_READ && (meet_at_edge == 0 || meet_after == 0))
      msl_tb_report::error($sformatf("%s: the sweep does not cross the job end", kind.name()));
  endtask

  // A sign with one-byte window writes at both ends of its result field and
  // window reads of the same words, from the doorbell until a write is taken.
  // Every write up to the completion must be refused, and the signature must
  // come out whole with only the taken byte changed.
  localparam int STREAM_STAGING = 40;  // write and read pairs from the doorbell
  localparam int STREAM_PAUSE = 49_000;

  task automatic result_write_stream(input bit [255:0] d);
    string name = "window writes across the result writes";
    desc_t desc = make_desc(8'h01, 8'h00, 0, 0, 32'h4E_0001, IN_ADDR, 64, OUT_ADDR, 64);
    bit [255:0] e = rng.wide256();
    bit [255:0] k, want_r, want_s, qx, qy;
    msl_ossl_pkg::p256_seed_t seed;
    byte unsigned bytes[$];
    byte unsigned out_bytes[$];
    byte unsigned want[$];
    bit [31:0] data;
    bit [1:0] resp;
    bit ended;
    longint refused_last = -1;
    longint taken_at = -1;
    int refused = 0;
    int taken_byte = 0;
    bit [7:0] taken_value = 0;

    be_bytes(e, bytes);
    be_bytes(d, bytes);
    add_secret(d);
    window_put(IN_ADDR, bytes);
    bytes.delete();
    repeat (64) bytes.push_back(8'h00);
    window_put(OUT_ADDR, bytes);
    write_desc(desc);
    reg_write(32'h048, 32'h1);
    ent_taken.delete();
    run_is_sign = 1;
    meet_ring();

    /*verilator unroll_disable*/
    for (int i = 0; taken_at < 0 && i < JOB_LIMIT / 4; i++) begin
      int at = (i % 2) ? OUT_ADDR + 63 : OUT_ADDR;
      bit [7:0] value = 8'(8'h81 + 2 * i);
      // Only the staging and the result writes meet the window, so the
      // engine run in between is skipped
      if (i == STREAM_STAGING) idle(STREAM_PAUSE);
      axil_write(32'h1000 + (at & ~3), 32'(value) << (8 * (at & 3)), 4'b0001 << (at & 3), resp);
      if (resp == 2'b10) begin
        refused++;
        refused_last = bvalid_rise;
      end else if (resp == 2'b00) begin
        taken_at    = bvalid_rise;
        taken_byte  = at - OUT_ADDR;
        taken_value = value;
      end else begin
        msl_tb_report::error($sformatf("%s: response %0d", name, resp));
      end
      axil_read(32'h1000 + (at & ~7) + 4 * (i % 2), data, resp);
      if (resp != 2'b00) msl_tb_report::error($sformatf("%s: read response %0d", name, resp));
    end
    meet_wait_end(name, ended);
    if (!ended) return;
    msl_tb_report::info($sformatf(
                        "%s: %0d refused, the last at edge %0d, completion at edge %0d",
                        name,
                        refused,
                        refused_last - 1,
                        irq_rise - 2
                        ));
    if (taken_at < 0) msl_tb_report::error($sformatf("%s: no write taken after the job", name));
    if (refused_last > irq_rise - 1 || taken_at < irq_rise)
      msl_tb_report::error($sformatf("%s: a window write answered against BUSY", name));
    if (refused_last < irq_rise - 20)
      msl_tb_report::error($sformatf("%s: the writes do not reach the completion", name));

    reg_read(32'h054, data);
    check_status(name, data[7:0], 8'h00);
    if (ent_taken.size() != 6)
      msl_tb_report::error($sformatf("%s: %0d entropy words", name, ent_taken.size()));
    /*verilator unroll_disable*/
    for (int i = 0; i < 5; i++) seed[i] = ent_taken[i];
    void'(msl_ossl_pkg::p256_nonce(seed, k));
    add_secret(k);
    void'(msl_ossl_pkg::p256_sign(d, e, k, want_r, want_s));
    be_bytes(want_r, want);
    be_bytes(want_s, want);
    window_get(OUT_ADDR, 64, out_bytes);
    if (out_bytes[taken_byte] != taken_value)
      msl_tb_report::error($sformatf("%s: the taken write is not in the window", name));
    out_bytes[taken_byte] = want[taken_byte];
    if (out_bytes != want)
      msl_tb_report::error($sformatf("%s: signature differs from OpenSSL", name));
    void'(msl_ossl_pkg::p256_pubkey(d, qx, qy));
    $fdisplay(signature_file, "%064x %064x %064x %064x %064x", qx, qy, e, want_r, want_s);
  endtask

  // Tamper rises once in each cycle of the staging of the test job. A rise
  // before the dispatcher takes the job leaves it INVALID_INPUT, and every
  // rise after that ends it TAMPER.
  task automatic tamper_staging_sweep(output int lost);
    string name = "tamper across the staging";
    desc_t desc;
    bit [31:0] data;
    bit ended;
    int tampered = 0;
    lost = 0;
    meet_job(desc);
    /*verilator unroll_disable*/
    for (int delay = 0; delay < 2 * MEET_STAGING; delay++) begin
      string  point = $sformatf("%s, %0d cycles after the doorbell", name, delay);
      longint tamper_at;
      meet_ring();
      idle(delay);
      tamper    = 1'b1;
      tamper_at = cycle;
      repeat (4) @(negedge clk);
      tamper = 1'b0;
      meet_wait_end(name, ended);
      if (!ended) return;
      reg_read(32'h054, data);
      if (data[7:0] == 8'h0E) begin
        tampered++;
        if (tamper_at > irq_rise - 2)
          msl_tb_report::error($sformatf("%s: TAMPER after the completion", point));
      end else begin
        check_status(point, data[7:0], 8'h07);
        if (tampered > 0) begin
          lost++;
          msl_tb_report::info($sformatf(
                              "%s: ends INVALID_INPUT after an earlier rise ended TAMPER", point));
        end
      end
    end
    if (tampered == 0) msl_tb_report::error($sformatf("%s: no job ended TAMPER", name));
  endtask

  // Both READY and every load outcome depend on the fuse port only, so with
  // fuse_req_ready held high every reset runs to the same edges
  task automatic doorbell_ready_sweep();
    string name = "doorbell around READY";
    desc_t desc = make_desc(8'h09, 8'h00, 0, 0, 32'h4F_0001, IN_ADDR, 64, OUT_ADDR, 64);
    bit [7:0] want = model.decode(desc, int'(BUS_FUNC));
    longint ready_after = 0;
    longint nearest = 1000;
    longint farthest = -1000;
    fuse_clear();
    fuse_ready_steady = 1;
    /*verilator unroll_disable*/
    for (int offset = -11; offset <= 6; offset++) begin
      string point = $sformatf("%s, offset %0d", name, offset);
      bit [31:0] data;
      longint aim;
      longint rung;
      int polls = 0;
      reset_block(point);
      if (offset < -10) begin
        wait_ready(name);
        ready_after = fuse_rsp_last - released_at;
        continue;
      end
      aim = released_at + ready_after + longint'(offset);
      write_desc(desc);
      reg_write(32'h048, 32'h1);
      if (cycle > aim) msl_tb_report::error($sformatf("%s: setup ends after the aim", point));
      while (cycle < aim) @(negedge clk);
      irq_rise = -1;
      ring();
      rung = bvalid_rise;
      do begin
        reg_read(32'h044, data);
        if (data[1] && !data[2]) msl_tb_report::error($sformatf("%s: DONE before READY", point));
        polls++;
      end while (!data[1] && polls < 1000);
      if (data[1:0] != 2'b10) msl_tb_report::error($sformatf("%s: STATUS 0x%08x", point, data));
      if (irq_rise <= fuse_rsp_last)
        msl_tb_report::error($sformatf("%s: completion before the loader's last read", point));
      reg_read(32'h054, data);
      check_status(point, data[7:0], want);
      reg_read(32'h050, data);
      if (data != desc.tag) msl_tb_report::error($sformatf("%s: CPL_TAG 0x%08x", point, data));
      if (rung - fuse_rsp_last < nearest) nearest = rung - fuse_rsp_last;
      if (rung - fuse_rsp_last > farthest) farthest = rung - fuse_rsp_last;
    end
    msl_tb_report::info($sformatf(
                        "%s: doorbells taken %0d to %0d edges after the last header response",
                        name,
                        nearest - 1,
                        farthest - 1
                        ));
    if (nearest > 0 || farthest < 4)
      msl_tb_report::error($sformatf("%s: the sweep does not cross READY", name));
    fuse_ready_steady = 0;
  endtask

  task automatic ready_poll(input string name);
    bit [31:0] data;
    int polls = 0;
    do begin
      idle(20);
      reg_read(32'h044, data);
      polls++;
    end while (!data[2] && polls < LOAD_LIMIT / 20);
    if (!data[2]) msl_tb_report::error($sformatf("%s: READY not set", name));
  endtask

  // One reset, with tamper high for 20 cycles from an edge counted from the
  // header request of slot 0. Later slots must end TAMPER (slots 1, 2 and 31
  // are read), slot 0 is empty, and no key word of slot 1 is read.
  task automatic tamper_load_point(input string name, input int offset, output load_result_e result,
                                   output bit [7:0] status);
    bit [31:0] data;
    int waited = 0;
    fuse_reads.delete();
    reset_block(name);
    while (header_taken.size() == 0 && waited < LOAD_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (offset >= 0) begin
      while (cycle < header_taken[0] + offset) @(negedge clk);
      tamper = 1'b1;
      repeat (20) @(negedge clk);
      tamper = 1'b0;
    end
    ready_poll(name);
    reg_read(32'h080, data);
    result = load_result_e'(data[9:8]);
    status = data[23:16];
    if (offset < 0) return;
    if (data[0]) msl_tb_report::error($sformatf("%s: slot 0 valid after tamper", name));
    check_slot(name, 1, 0, LOAD_REFUSED, 8'h0E);
    check_slot(name, 2, 0, LOAD_REFUSED, 8'h0E);
    check_slot(name, NUM_SLOTS - 1, 0, LOAD_REFUSED, 8'h0E);
    reg_read(32'h060, data);
    if (data[1:0] != 2'b11) msl_tb_report::error($sformatf("%s: FUSE_STATUS 0x%08x", name, data));
    foreach (fuse_reads[i])
      if (fuse_reads[i] >= KEY_WORD_BASE + 8 && fuse_reads[i] < KEY_WORD_BASE + 12)
        msl_tb_report::error($sformatf("%s: key word %0d of slot 1 read", name, fuse_reads[i]));
  endtask

  // Sweeps tamper from the header request of slot 0 to that of slot 1, every
  // second cycle and every cycle over the last 14, after a reset without
  // tamper that measures the span. The slot ends TAMPER up to some edge and
  // LOAD_DONE from the next.
  task automatic tamper_load_sweep(input string name);
    load_result_e result;
    bit [7:0] status;
    longint span = 0;
    bit late_seen = 0;
    int tampered = 0;
    int offset = -1;
    fuse_ready_steady = 1;
    while (offset <= int'(span) + 2) begin
      string point = $sformatf("%s, tamper %0d cycles after the header request", name, offset);
      tamper_load_point(point, offset, result, status);
      if (offset < 0) begin
        if (result != LOAD_DONE)
          msl_tb_report::error($sformatf("%s: slot 0 ends %0d without tamper", name, result));
        if (header_taken.exists(1)) span = header_taken[1] - header_taken[0];
        else msl_tb_report::error($sformatf("%s: no header request of slot 1", name));
        offset = 0;
        continue;
      end
      offset += (offset < int'(span) - 12) ? 2 : 1;
      if (result == LOAD_REFUSED && status == 8'h0E) begin
        tampered++;
        if (late_seen) msl_tb_report::error($sformatf("%s: TAMPER after LOAD_DONE", point));
      end else if (result == LOAD_DONE) begin
        late_seen = 1;
      end else begin
        msl_tb_report::error($sformatf("%s: slot 0 ends %0d status 0x%02x", point, result, status));
      end
    end
    msl_tb_report::info($sformatf(
                        "%s: %0d tamper edges of %0d end the load TAMPER", name, tampered, span));
    if (tampered == 0 || !late_seen)
      msl_tb_report::error($sformatf("%s: the sweep does not cross the end of the load", name));
    fuse_ready_steady = 0;
  endtask

  // A refused load cancels its reservation, which zeroizes the slot. The
  // sweep passes one slot a cycle on its way there and holds the key store's
  // load port while it clears the slot. Each pair is a key of zero followed by
  // key material past the last fuse word, so the error words of the second
  // load may wait on that sweep. The pairs start 0 to 12 slots after the
  // sweep's last stop, over four resets (-1 ends a reset's list).
  localparam int PAST_END_PAIRS[17] = '{0, 3, 7, 12, 18, 25, -1, 6, 15, 25, -1, 9, 21, -1, 11, 25, -1};

  task automatic fuse_past_end_after_cancel();
    int pairs[$];
    foreach (PAST_END_PAIRS[k]) begin
      if (PAST_END_PAIRS[k] >= 0) begin
        pairs.push_back(PAST_END_PAIRS[k]);
        continue;
      end
      fuse_clear();
      foreach (pairs[i]) begin
        fuse_key(pairs[i], 256'h0);
        fuse_mem[pairs[i]+1] = {1'b1, 15'h0, 16'hFFFD, 16'd32, 8'h0, 8'h00};
      end
      fuse_ready_steady = 1;
      reset_block("key past the fuse space");
      ready_poll("key past the fuse space");
      fuse_ready_steady = 0;
      foreach (pairs[i]) begin
        check_slot("key of zero", pairs[i], 0, LOAD_REFUSED, 8'h07);
        check_slot("key past the fuse space", pairs[i] + 1, 0, LOAD_REFUSED, 8'h09);
      end
      pairs.delete();
    end
  endtask

  // P-521 RESULT AT THE WINDOW START
  // A 66-byte field starts 6 pad bytes before its first whole word, so with
  // OUT_ADDR 0 the first word of Qx holds only pad bytes and lies below the
  // window. The run takes about 530,000 cycles.
  localparam int P521_KEYGEN_LIMIT = 700_000;

  task automatic p521_window_start();
    string name = "P-521 EC_KEYGEN with OUT_ADDR 0";
    byte unsigned material[$];
    byte unsigned want[$];
    byte unsigned got[$];
    byte unsigned tail[$];
    byte unsigned tail_after[$];
    bit [31:0] data;
    num_t d, qx, qy;
    int waited = 0;
    p521_key(material);
    material[P521_BYTES-1] = material[P521_BYTES-1] | 8'h01;
    /*verilator unroll_disable*/
    for (int i = 0; i < P521_BYTES; i++) d[8*(P521_BYTES-1-i)+:8] = material[i];
    add_secret_bytes(material);
    window_put(IN_ADDR, material);
    fill_pattern(2 * P521_BYTES, 64, tail);
    write_desc(make_desc(8'h03, 8'h02, 0, 0, 32'h52_0000, IN_ADDR, P521_BYTES, 0, 2 * P521_BYTES));
    ring();
    do begin
      idle(1000);
      waited += 1000;
      reg_read(32'h044, data);
    end while (!data[1] && waited < P521_KEYGEN_LIMIT);
    if (!data[1]) msl_tb_report::error($sformatf("%s: no completion", name));
    reg_read(32'h054, data);
    check_status(name, data[7:0], 8'h00);
    if (ec_pubkey(2, d, qx, qy) != 0) msl_tb_report::error($sformatf("%s: no reference key", name));
    /*verilator unroll_disable*/
    for (int i = P521_BYTES - 1; i >= 0; i--) want.push_back(qx[8*i+:8]);
    /*verilator unroll_disable*/
    for (int i = P521_BYTES - 1; i >= 0; i--) want.push_back(qy[8*i+:8]);
    window_get(0, 2 * P521_BYTES, got);
    if (got != want) msl_tb_report::error($sformatf("%s: public key differs from OpenSSL", name));
    window_get(2 * P521_BYTES, 64, tail_after);
    if (tail_after != tail) msl_tb_report::error($sformatf("%s: bytes after Qy written", name));
  endtask

  // RESET VALUES
  // Read with the loader still scrubbing, so no slot has a result yet
  task automatic reset_values_check(input string name);
    bit [31:0] data;
    int offsets[$] = {
      'h044, 'h048, 'h04C, 'h050, 'h054, 'h058, 'h05C, 'h060, 'h064, 'h100, 'hEFC, 'hF04, 'hFFC
    };
    /*verilator unroll_disable*/
    for (int s = 0; s < NUM_SLOTS; s++) offsets.push_back('h080 + 4 * s);
    /*verilator unroll_disable*/
    for (int i = 0; i < DESC_WORDS; i++) offsets.push_back(4 * i);
    foreach (offsets[i]) begin
      bit [31:0] want = (offsets[i] == 'h044) ? 32'h10 : 32'h0;
      reg_read(offsets[i], data);
      if (data != want)
        msl_tb_report::error($sformatf("%s: 0x%03x reads 0x%08x", name, offsets[i], data));
    end
    if (irq) msl_tb_report::error($sformatf("%s: irq high after reset", name));
    if (header_taken.exists(0))
      msl_tb_report::error($sformatf("%s: the loader started before the reads ended", name));
  endtask

  // A completed job leaves every register set, and a sign is running as the
  // reset falls. After it a window write is taken at once and stays.
  task automatic reset_values(input bit [255:0] d);
    string name = "reset with registers set and a job running";
    bit [31:0] data;
    bit [7:0] status;
    byte unsigned bytes[$];
    byte unsigned after[$];
    reg_write(32'h048, 32'h1);
    other_job("completion before the reset", make_desc(
              8'h09, 8'h00, 0, 0, 32'h4F_00FF, IN_ADDR, 64, OUT_ADDR, 64));
    if (!irq) msl_tb_report::error($sformatf("%s: irq low before the reset", name));
    sign("sign cut by reset", 0, 0, d, IN_ADDR, OUT_ADDR, 0);
    repeat (1000) @(negedge clk);
    reset_block(name, 0, 1);
    run_is_sign = 0;
    bytes = {8'h3C, 8'h5A, 8'hA5, 8'hC3, 8'h0F, 8'hF0, 8'h69, 8'h96};
    window_put(OUT_ADDR, bytes);
    wait_ready(name);
    window_get(OUT_ADDR, 8, after);
    if (after != bytes) msl_tb_report::error($sformatf("%s: window write after reset lost", name));
    reg_read(32'h044, data);
    if (data[1:0] != 2'b00) msl_tb_report::error($sformatf("%s: STATUS 0x%08x", name, data));
    other_job("job after the reset", make_desc(
              8'h09, 8'h00, 0, 0, 32'h4F_0100, IN_ADDR, 64, OUT_ADDR, 64));
  endtask

  // TESTS
  bit [255:0] key0, key5, key6, key_inline;

  // 66 bytes with a zero top byte lie below the P-521 order
  function automatic void p521_key(output byte unsigned material[$]);
    material.delete();
    material.push_back(8'h00);
    /*verilator unroll_disable*/
    for (int i = 1; i < P521_BYTES; i++) material.push_back(8'(rng.next()));
  endfunction

  task automatic run_p521();
    int total;
    section("p521_window_start");
    fuse_clear();
    reset_block("P-521 run");
    wait_ready("P-521 run");
    p521_window_start();
    verdict(1);
    total = msl_tb_report::errors + reset_port_errors + hold_errors;
    $display("TEST rot_p521_all %s %0d errors", total == 0 ? "PASS" : "FAIL", total);
  endtask

  task automatic run();
    bit [31:0] data;
    bit [7:0] status;
    byte unsigned bytes[$];
    byte unsigned saved[$];
    int lost_rises;

    if (!$value$plusargs("signatures=%s", signature_path)) signature_path = "rot_signatures.txt";
    signature_file = $fopen(signature_path, "w");
    void'(msl_ossl_pkg::p256_order(P256_N));
    key0 = rng.wide256() % P256_N;
    key5 = rng.wide256() % P256_N;
    key6 = rng.wide256() % P256_N;
    key_inline = rng.wide256() % P256_N;

    // fuse image: good keys in 0, 5 and 6, a header read error in 1, a key
    // of zero in 2, n itself in 4, and a read error in the key material of 3
    fuse_clear();
    fuse_key(0, key0);
    fuse_key(5, key5);
    fuse_key(6, key6);
    fuse_mem[1] = {1'b1, 63'h0};
    fuse_bad[1] = 1;
    fuse_key(2, 256'h0);
    fuse_key(3, key0);
    fuse_bad[KEY_WORD_BASE+8*3+2] = 1;
    fuse_key(4, P256_N);

    section("first_access");
    reset_block("first reset");
    // a start before READY is held until the loader is done
    sign("start before ready", 0, 0, key_inline, IN_ADDR, OUT_ADDR, 0);
    verdict();

    section("fuse_load");
    wait_ready("fuse load");
    model.reset();
    model.load_reserved(0, 64'h2);
    model.load_done(0, key0, 1);
    model.load_reserved(5, 64'h2);
    model.load_done(5, key5, 1);
    model.load_reserved(6, 64'h2);
    model.load_done(6, key6, 1);
    check_slot("fuse load", 0, 1, LOAD_DONE, 0);
    check_slot("fuse load", 1, 0, LOAD_FUSE_ERR, 0);
    check_slot("fuse load", 2, 0, LOAD_REFUSED, 8'h07);
    check_slot("fuse load", 3, 0, LOAD_REFUSED, 8'h09);
    check_slot("fuse load", 4, 0, LOAD_REFUSED, 8'h07);
    check_slot("fuse load", 5, 1, LOAD_DONE, 0);
    check_slot("fuse load", 6, 1, LOAD_DONE, 0);
    check_slot("fuse load", 7, 0, LOAD_NONE, 0);
    reg_read(32'h060, data);
    if (data[1:0] != 2'b11) msl_tb_report::error($sformatf("FUSE_STATUS 0x%08x", data));
    verdict();

    section("sign_inline");
    finish_sign(pending_name, pending_desc, pending_e, pending_d);
    sign("inline key, odd addresses", 0, 0, key_inline, IN_ADDR_ODD, OUT_ADDR_ODD);
    sign("inline key zero", 0, 0, 256'h0, IN_ADDR, OUT_ADDR);
    verdict();

    section("sign_fuse_slot");
    sign("slot 0", 1, 0, 0, IN_ADDR, OUT_ADDR);
    sign("slot 5", 1, 5, 0, IN_ADDR_ODD, OUT_ADDR);
    sign("slot 2, load refused", 1, 2, 0, IN_ADDR, OUT_ADDR);
    verdict();

    section("other_opcodes");
    begin
      byte unsigned zeros[$];
      repeat (520) zeros.push_back(8'h00);
      window_put(IN_ADDR, zeros);
    end
    // Zero inputs: r = 0, d = 0, e = 0 and m = N fail the staging checks, and
    // u = 0 is a low-order point that the X25519 program answers ZERO_RESULT
    other_job("bus KEY_LOAD", make_desc(8'h08, 8'h00, 0, 9, 1, IN_ADDR, 32, 0, 0));
    other_job("verify P-256", make_desc(8'h02, 8'h00, 0, 0, 2, IN_ADDR, 160, 0, 0), 8'h07);
    other_job("keygen P-256", make_desc(8'h03, 8'h00, 0, 0, 3, IN_ADDR, 32, OUT_ADDR, 64), 8'h07);
    other_job("ECDH P-256", make_desc(8'h04, 8'h00, 0, 0, 4, IN_ADDR, 96, OUT_ADDR, 32), 8'h07);
    other_job("X25519", make_desc(8'h05, 8'h03, 0, 0, 5, IN_ADDR, 64, OUT_ADDR, 32), 8'h0B);
    other_job("RSA CRT sign", make_desc(8'h06, 8'h04, 1, 0, 6, IN_ADDR, 256, OUT_ADDR, 256));
    other_job("RSA public", make_desc(8'h07, 8'h04, 0, 0, 7, IN_ADDR, 516, OUT_ADDR, 256), 8'h07);
    other_job("sign P-384", make_desc(8'h01, 8'h01, 0, 0, 8, IN_ADDR, 96, OUT_ADDR, 96), 8'h07);
    other_job("bad opcode", make_desc(8'h09, 8'h00, 0, 0, 9, IN_ADDR, 64, OUT_ADDR, 64));
    other_job("bad length", make_desc(8'h01, 8'h00, 0, 0, 10, IN_ADDR, 60, OUT_ADDR, 64));
    verdict();

    section("window_range");
    begin
      desc_t desc;
      // operands past the window end and a result past the window end
      desc = make_desc(8'h01, 8'h00, 0, 0, 11, 'hFF0, 64, OUT_ADDR, 64);
      write_desc(desc);
      ring();
      wait_done("operand past the window", status);
      check_status("operand past the window", status, 8'h09);
      desc = make_desc(8'h01, 8'h00, 0, 0, 12, FUSE_SPACE_BASE + 64'(KEY_WORD_BASE * 8), 64,
                       OUT_ADDR, 64);
      write_desc(desc);
      ring();
      wait_done("fuse space from the bus", status);
      check_status("fuse space from the bus", status, 8'h09);
    end
    verdict();

    section("window_busy");
    window_get('h800, 8, saved);
    sign("sign with window writes", 0, 0, key_inline, IN_ADDR, OUT_ADDR, 0);
    repeat (300) @(negedge clk);
    bytes = {8'h11, 8'h22, 8'h33, 8'h44, 8'h55, 8'h66, 8'h77, 8'h88};
    window_put('h800, bytes, 2'b10);
    reg_write(32'h000, 32'hFFFF_FFFF, 2'b10);
    ring(2'b10);
    reg_read(32'h044, data);
    if (!data[0]) msl_tb_report::error("window busy: BUSY not set during the job");
    finish_sign(pending_name, pending_desc, pending_e, pending_d);
    window_get('h800, 8, bytes);
    if (bytes != saved) msl_tb_report::error("window busy: a refused write changed the window");
    verdict();

    section("irq_back_to_back");
    reg_write(32'h048, 32'h1);
    reg_write(32'h04C, 32'h1);
    /*verilator unroll_disable*/
    for (int j = 0; j < 2; j++) begin
      sign($sformatf("back to back %0d", j), 1, 6, 0, IN_ADDR, OUT_ADDR, 0);
      /*verilator unroll_disable*/
      for (int w = 0; w < JOB_LIMIT && !irq; w++) @(negedge clk);
      if (!irq) msl_tb_report::error("irq not raised at completion");
      finish_sign(pending_name, pending_desc, pending_e, pending_d);
      reg_read(32'h04C, data);
      if (!data[0]) msl_tb_report::error("IRQ_STATUS clear with irq high");
      reg_write(32'h04C, 32'h1);
      repeat (2) @(negedge clk);
      if (irq) msl_tb_report::error("irq still high after the clear");
    end
    reg_write(32'h048, 32'h0);
    verdict();

    section("tamper_job");
    sign("tamper in a slot job", 1, 0, 0, IN_ADDR, OUT_ADDR, 0);
    /*verilator unroll_disable*/
    for (int w = 0; w < JOB_LIMIT && !dut.u_engine.eng.busy; w++) @(negedge clk);
    repeat (5000) @(negedge clk);
    tamper = 1'b1;
    model.tamper = 1;
    wait_done("tamper in a slot job", status);
    check_status("tamper in a slot job", status, 8'h0E);
    repeat (600) @(negedge clk);
    /*verilator unroll_disable*/
    for (int s = 0; s < NUM_SLOTS; s++) model.zeroize(s);
    check_slot("after tamper", 0, 0, LOAD_DONE, 0);
    check_slot("after tamper", 5, 0, LOAD_DONE, 0);
    sign("slot job while tamper is high", 1, 5, 0, IN_ADDR, OUT_ADDR);
    tamper = 1'b0;
    model.tamper = 0;
    sign("slot job after tamper", 1, 0, 0, IN_ADDR, OUT_ADDR);
    sign("inline key after tamper", 0, 0, key_inline, IN_ADDR, OUT_ADDR);
    verdict();

    // second reset, tamper while the loader's second KEY_LOAD runs on the engine
    section("tamper_load");
    fuse_clear();
    fuse_key(0, key0);
    fuse_key(1, key5);
    fuse_key(2, key6);
    reset_block("second reset");
    // KEY_LOAD of a P-256 key is staged and checked by the dispatcher without
    // an engine program, so the tamper lands while its key words are read
    /*verilator unroll_disable*/
    for (int w = 0; w < LOAD_LIMIT && !(dut.u_fuse.slot == 5'd1 && dut.stage_fuse.req_valid); w++)
      @(negedge clk);
    if (dut.u_fuse.slot != 5'd1)
      msl_tb_report::error("tamper load: key material of slot 1 never read");
    tamper = 1'b1;
    repeat (50) @(negedge clk);
    tamper = 1'b0;
    wait_ready("tamper load");
    check_slot("tamper load", 0, 0, LOAD_DONE, 0);
    check_slot("tamper load", 1, 0, LOAD_REFUSED, 8'h0E);
    check_slot("tamper load", 2, 0, LOAD_REFUSED, 8'h0E);
    check_slot("tamper load", 9, 0, LOAD_REFUSED, 8'h0E);
    model.reset();
    sign("slot job after load tamper", 1, 0, 0, IN_ADDR, OUT_ADDR);
    sign("inline key after load tamper", 0, 0, key_inline, IN_ADDR, OUT_ADDR);
    verdict();

    // third reset, a tamper pulse that begins and ends while the loader's
    // KEY_LOAD of slot 1 waits for the dispatcher. The decode is held off by
    // forcing its scrub flag low, and slot 1 must not load after the
    // zeroization.
    section("tamper_load_waiting");
    reset_block("third reset");
    /*verilator unroll_disable*/
    for (int w = 0; w < LOAD_LIMIT && !(dut.u_fuse.slot == 5'd1 && dut.u_fuse.header_req); w++)
      @(negedge clk);
    if (dut.u_fuse.slot != 5'd1)
      msl_tb_report::error("tamper load waiting: the loader never reached slot 1");
    force dut.scrub_done = 1'b0;
    /*verilator unroll_disable*/
    for (int w = 0; w < LOAD_LIMIT && !dut.load_job.job_valid; w++) @(negedge clk);
    if (!dut.load_job.job_valid)
      msl_tb_report::error("tamper load waiting: KEY_LOAD of slot 1 never offered");
    repeat (5) @(negedge clk);
    tamper = 1'b1;
    repeat (3) @(negedge clk);
    tamper = 1'b0;
    repeat (20) @(negedge clk);
    release dut.scrub_done;
    wait_ready("tamper load waiting");
    check_slot("tamper load waiting", 0, 0, LOAD_DONE, 0);
    check_slot("tamper load waiting", 1, 0, LOAD_REFUSED, 8'h0E);
    check_slot("tamper load waiting", 2, 0, LOAD_REFUSED, 8'h0E);
    verdict();

    section("window_result_crossing");
    keygen_across_end(31);
    sign_across_end(31);
    verdict();

    section("reset_irq_entropy");
    reset_irq_entropy(key_inline);
    verdict(1);

    section("reset_register_responses");
    reset_register_responses();
    verdict(1);

    section("reset_fuse_request");
    reset_fuse_request();
    verdict(1);

    // The first key word of a P-256 and of a P-521 image answers with an
    // error, and the next request waits 30 cycles. Slot 3 holds a P-521 image
    // whose neighbouring words belong to no image and answer with errors.
    section("fuse_read_error_wait");
    begin
      int stall_waits;
      fuse_clear();
      fuse_key(0, key0);
      fuse_bad[KEY_WORD_BASE] = 1;
      fuse_stall_after[KEY_WORD_BASE] = 31;
      fuse_key(1, key5);
      p521_key(bytes);
      fuse_image(2, 8'h02, P521_WORD_A, bytes);
      fuse_bad[P521_WORD_A] = 1;
      fuse_stall_after[P521_WORD_A] = 31;
      p521_key(bytes);
      fuse_image(3, 8'h02, P521_WORD_B, bytes);
      fuse_bad[P521_WORD_B-1] = 1;
      fuse_bad[P521_WORD_B+9] = 1;
      stall_waits = fuse_stall_waits;
      fuse_reads.delete();
      reset_block("fuse read errors");
      wait_ready("fuse read errors");
      check_slot("fuse read errors", 0, 0, LOAD_REFUSED, 8'h09);
      check_slot("fuse read errors", 1, 1, LOAD_DONE, 0);
      check_slot("fuse read errors", 2, 0, LOAD_REFUSED, 8'h09);
      if (fuse_stall_waits == stall_waits)
        msl_tb_report::error("fuse read errors: no request waited through a stall");
    end
    verdict(1);

    section("fuse_p521_key_word");
    begin
      int outside = 0;
      byte unsigned point[$];
      check_slot("P-521 key word", 3, 1, LOAD_DONE, 0);
      reg_read(32'h080 + 4 * 3, data);
      if (data[7:4] != 4'd3)
        msl_tb_report::error($sformatf("P-521 key word: SLOT_STATUS[3] KEY_TYPE %0d", data[7:4]));
      reg_read(32'h060, data);
      if (data[1:0] != 2'b11) msl_tb_report::error($sformatf("FUSE_STATUS 0x%08x", data));

      // Px above p is refused at staging, after decode has accepted the slot
      repeat (P521_BYTES) point.push_back(8'hFF);
      repeat (P521_BYTES) point.push_back(8'h00);
      window_put(IN_ADDR, point);
      write_desc(make_desc(8'h04, 8'h02, 1, 3, 32'h3E_0003, IN_ADDR, 2 * P521_BYTES, OUT_ADDR,
                           P521_BYTES));
      ring();
      wait_done("P-521 slot in ECDH", status);
      check_status("P-521 slot in ECDH", status, 8'h07);

      foreach (fuse_reads[i])
        if (fuse_reads[i] >= NUM_SLOTS && !fuse_mem.exists(fuse_reads[i])) outside++;
      msl_tb_report::info($sformatf(
                          "P-521 key word: %0d fuse reads outside headers and key material",
                          outside));
    end
    verdict();

    section("fuse_tamper_header_wait");
    fuse_clear();
    fuse_key(1, key5);
    fuse_key(2, key6);
    tamper_while_waiting("tamper while a header waits", 0);
    check_slot("tamper while a header waits", 0, 0, LOAD_NONE, 0);
    check_slot("tamper while a header waits", 1, 0, LOAD_REFUSED, 8'h0E);
    check_slot("tamper while a header waits", 31, 0, LOAD_REFUSED, 8'h0E);
    verdict(1);

    section("fuse_tamper_key_wait");
    fuse_clear();
    fuse_key(0, key0);
    fuse_key(1, key5);
    tamper_while_waiting("tamper while a key word waits", 0);
    check_slot("tamper while a key word waits", 0, 0, LOAD_REFUSED, 8'h0E);
    check_slot("tamper while a key word waits", 1, 0, LOAD_REFUSED, 8'h0E);
    verdict(1);

    section("meet_busy_edges");
    /*verilator unroll_disable*/
    for (int kind = MEET_WINDOW_WRITE; kind <= MEET_IRQ_CLEAR; kind++) begin
      if (kind == MEET_IRQ_CLEAR) begin
        verdict();
        section("meet_irq_clear");
      end
      meet_sweep(meet_e'(kind));
    end
    verdict();

    section("meet_result_write");
    result_write_stream(key_inline);
    verdict();

    section("tamper_staging");
    tamper_staging_sweep(lost_rises);
    verdict();

    // A job that a rise in an earlier cycle ends TAMPER must end TAMPER at
    // every later rise up to its end
    section("tamper_rise_in_decode");
    if (lost_rises > 0)
      msl_tb_report::error($sformatf("%0d tamper rises during the job are not seen", lost_rises));
    verdict();

    // The window end falls in each field of a verify in turn, from Qy back to r
    section("window_range_fields");
    foreach (VERIFY_ADDRS[i])
      other_job($sformatf("verify from 0x%03x", VERIFY_ADDRS[i]), make_desc(
                8'h02, 8'h00, 0, 0, 32'h4C_0000 + i, VERIFY_ADDRS[i], 160, 0, 0), 8'h09);
    verdict();

    section("meet_doorbell_ready");
    doorbell_ready_sweep();
    verdict(1);

    section("meet_tamper_load");
    fuse_clear();
    fuse_key(0, key0);
    fuse_key(1, key5);
    tamper_load_sweep("tamper across the load of slot 0");
    verdict(1);

    // Key material that runs past the last fuse word is refused at staging
    section("fuse_key_past_end");
    fuse_past_end_after_cancel();
    verdict(1);

    section("reset_register_values");
    reset_values(key_inline);
    verdict(1);

    // Every engine run here is a P-256 sign. Runs cut short by tamper end
    // ABORTED and are left out of the figure.
    section("sign_cycles");
    begin
      longint least = -1;
      longint most = -1;
      int complete = 0;
      foreach (eng_run_cycles[i]) begin
        if (!eng_run_ok[i]) continue;
        complete++;
        if (least < 0 || eng_run_cycles[i] < least) least = eng_run_cycles[i];
        if (eng_run_cycles[i] > most) most = eng_run_cycles[i];
      end
      $display(
          "MEASURE P-256 sign dispatch to done: min %0d max %0d spread %0d cycles over %0d runs, target at most %0d",
          least, most, most - least, complete, SIGN_CYCLES_TARGET);
      if (complete < 8) msl_tb_report::error($sformatf("only %0d complete sign runs", complete));
      if (most != least) msl_tb_report::error("sign run length varies");
      if (most > SIGN_CYCLES_TARGET) msl_tb_report::error("sign run length over target");
    end
    verdict();

    tamper_over_decode();

    $display("MEASURE rot key search: %0d reads against %0d secret windows, %0d hits",
             reads_searched, secret_window.size(), key_hits);
    $display("TEST rot_key_search %s", key_hits == 0 ? "PASS" : "FAIL");
    if (reset_port_errors == 0) $display("TEST rot_reset_ports PASS");
    else $display("TEST rot_reset_ports FAIL %0d outputs high with rst_n low", reset_port_errors);
    if (hold_errors == 0) $display("TEST rot_valid_held PASS");
    else $display("TEST rot_valid_held FAIL %0d requests or responses withdrawn", hold_errors);
    $fclose(signature_file);
    begin
      int total = msl_tb_report::errors + reset_port_errors + hold_errors;
      $display("TEST rot_all %s %0d errors", total == 0 ? "PASS" : "FAIL", total);
    end
  endtask

  // run() stays a statement of its own, so Verilator can split its coroutine
  initial begin
    if ($test$plusargs("p521_window_start")) begin
      run_p521();
      $finish;
    end
    run();
    $finish;
  end

endmodule
