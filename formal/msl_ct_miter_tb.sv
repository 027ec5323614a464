// Simulation of the proof harness: one job on random secrets, reporting the program's cycle count
module msl_ct_miter_tb;
  import msl_pkg::*;

  localparam int WORD_BITS = 16;
  localparam longint unsigned JOB_TIMEOUT = 100_000;

  logic clk;
  logic [NUM_CTX-1:0] ctx_ready;
  opcode_e ctx_op[NUM_CTX];
  size_e ctx_size[NUM_CTX];
  logic st_wr_valid;
  ctx_addr_t st_wr_addr;
  logic [CTX_BANKS-1:0] st_wr_mask;
  logic [CTX_BANKS-1:0][WORD_BITS-1:0] st_wr_public;
  logic [CTX_BANKS-1:0][WORD_BITS-1:0] st_wr_secret_a;
  logic [CTX_BANKS-1:0][WORD_BITS-1:0] st_wr_secret_b;
  longint unsigned cycle;

  msl_ct_miter u_miter (
      .clk           (clk),
      .ctx_ready     (ctx_ready),
      .ctx_op        (ctx_op),
      .ctx_size      (ctx_size),
      .abort         (1'b0),
      .st_wr_valid   (st_wr_valid),
      .st_wr_ctx     (1'b0),
      .st_wr_addr    (st_wr_addr),
      .st_wr_mask    (st_wr_mask),
      .st_wr_public  (st_wr_public),
      .st_rd_valid   (1'b0),
      .st_rd_ctx     (1'b0),
      .st_rd_addr    ('0),
      .zeroize       ('0),
      .st_wr_secret_a(st_wr_secret_a),
      .st_wr_secret_b(st_wr_secret_b)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycles the sequencer waited in JOB_DRAIN (state 4) for the fixed length after the work ended
  localparam logic [2:0] JOB_DRAIN = 3'd4;
  longint unsigned work_slack;
  initial work_slack = 0;
  always @(posedge clk) begin
    if (u_miter.u_engine_a.u_seq.state == JOB_DRAIN && u_miter.u_engine_a.u_seq.all_idle)
      work_slack <= work_slack + 1;
  end

  // STAGED VALUES
  // p = 2^32 - 5 and n = 2^32 - 17 with their -1/x mod 2^16, random field values
  // below 2^32 with zero guard words
  function automatic logic [WORD_BITS-1:0] public_word(input int addr);
    case (addr)
      0: return 16'hfffb;
      1: return 16'hffff;
      3: return 16'hcccd;
      4: return 16'hffef;
      5: return 16'hffff;
      7: return 16'hf0f1;
      8, 9, 11, 12: return WORD_BITS'($urandom());
      default: begin
        if (addr >= 16 && addr < 88 && (addr - 16) % 3 != 2) return WORD_BITS'($urandom());
        return '0;
      end
    endcase
  endfunction

  function automatic logic [WORD_BITS-1:0] secret_word(input int addr);
    if (addr == 128 || addr == 129 || addr == 144) return WORD_BITS'($urandom());
    return '0;
  endfunction

  initial begin
    longint unsigned start_cycle;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ctx_ready = '0;
    ctx_op = '{OP_EC_KEYGEN, OP_EC_KEYGEN};
    ctx_size = '{SZ_P256, SZ_P256};
    st_wr_valid = 1'b0;
    st_wr_addr = '0;
    st_wr_mask = '0;
    @(negedge clk);
    @(negedge clk);

    // Public words 0..95, then the key and entropy rows
    for (int row = 0; row < 20; row++) begin
      if (row >= 12 && row < 16) continue;
      st_wr_valid = 1'b1;
      st_wr_addr  = ctx_addr_t'(CTX_BANKS * row);
      st_wr_mask  = '1;
      for (int lane = 0; lane < CTX_BANKS; lane++) begin
        st_wr_public[lane]   = public_word(CTX_BANKS * row + lane);
        st_wr_secret_a[lane] = secret_word(CTX_BANKS * row + lane);
        st_wr_secret_b[lane] = secret_word(CTX_BANKS * row + lane);
      end
      @(negedge clk);
    end
    st_wr_valid  = 1'b0;

    ctx_ready[0] = 1'b1;
    while (!u_miter.u_engine_a.u_seq.start) @(negedge clk);
    ctx_ready[0] = 1'b0;
    start_cycle  = cycle;
    while (!u_miter.u_engine_a.u_seq.done && cycle - start_cycle < JOB_TIMEOUT) @(negedge clk);
    if (!u_miter.u_engine_a.u_seq.done) begin
      $display("TEST formal_ct_sim FAIL no done within %0d cycles", JOB_TIMEOUT);
    end else begin
      $display("program: %0d cycles from start to done, work ended %0d cycles before",
               cycle - start_cycle, work_slack);
      $display("TEST formal_ct_sim PASS status %s", u_miter.u_engine_a.u_seq.done_status.name());
    end
    $finish;
  end

endmodule
