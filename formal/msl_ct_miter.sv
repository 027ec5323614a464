// Two engines on equal public inputs and different secrets, whose control must match every cycle
`include "msl_ct_bundle.svh"
module msl_ct_miter
  import msl_pkg::*;
#(
    parameter int unsigned WORD_BITS    = 16,
    parameter int unsigned LANES        = 2,
    parameter int unsigned CTX_ROWS     = 64,
    parameter int unsigned SC_MAX_WORDS = 8,
    parameter int unsigned SMALL_SLOTS  = 12,
    parameter int unsigned LARGE_SLOTS  = 0,
    parameter int unsigned SMALL_WORDS  = 16,
    parameter int unsigned MAX_WORDS    = 16
) (
    input logic clk,

    // PUBLIC INPUTS, SHARED
    input logic      [  NUM_CTX-1:0]                ctx_ready,
    input opcode_e                                  ctx_op      [NUM_CTX],
    input size_e                                    ctx_size    [NUM_CTX],
    input logic                                     abort,
    input logic                                     st_wr_valid,
    input logic                                     st_wr_ctx,
    input ctx_addr_t                                st_wr_addr,
    input logic      [CTX_BANKS-1:0]                st_wr_mask,
    input logic      [CTX_BANKS-1:0][WORD_BITS-1:0] st_wr_public,
    input logic                                     st_rd_valid,
    input logic                                     st_rd_ctx,
    input ctx_addr_t                                st_rd_addr,
    input logic      [  NUM_CTX-1:0]                zeroize,

    // SECRET WORDS, ONE SET PER ENGINE
    input logic [CTX_BANKS-1:0][WORD_BITS-1:0] st_wr_secret_a,
    input logic [CTX_BANKS-1:0][WORD_BITS-1:0] st_wr_secret_b
);

  // The first cycle is in reset
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  msl_eng_if #(.WORD_BITS(WORD_BITS)) eng_a ();
  msl_eng_if #(.WORD_BITS(WORD_BITS)) eng_b ();

  // STAGING DATA
  // A lane whose word falls in the key or entropy area takes each engine's own
  // secret word, every other lane the shared public word.
  logic [CTX_BANKS-1:0] lane_secret;

  always_comb begin
    ctx_addr_t word;
    for (int unsigned lane = 0; lane < CTX_BANKS; lane++) begin
      word = st_wr_addr + ctx_addr_t'(lane);
      lane_secret[lane] = (word >= EC_KEY_BASE) && (word < EC_ENT_BASE + ctx_addr_t'(EC_ENT_MAX));
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < CTX_BANKS; lane++) begin
      eng_a.st_wr_data[lane] = lane_secret[lane] ? st_wr_secret_a[lane] : st_wr_public[lane];
      eng_b.st_wr_data[lane] = lane_secret[lane] ? st_wr_secret_b[lane] : st_wr_public[lane];
    end
  end

  // SHARED INPUTS
  assign eng_a.ctx_ready   = ctx_ready;
  assign eng_b.ctx_ready   = ctx_ready;
  assign eng_a.ctx_op      = ctx_op;
  assign eng_b.ctx_op      = ctx_op;
  assign eng_a.ctx_size    = ctx_size;
  assign eng_b.ctx_size    = ctx_size;
  assign eng_a.abort       = abort;
  assign eng_b.abort       = abort;
  assign eng_a.st_wr_valid = st_wr_valid;
  assign eng_b.st_wr_valid = st_wr_valid;
  assign eng_a.st_wr_ctx   = st_wr_ctx;
  assign eng_b.st_wr_ctx   = st_wr_ctx;
  assign eng_a.st_wr_addr  = st_wr_addr;
  assign eng_b.st_wr_addr  = st_wr_addr;
  assign eng_a.st_wr_mask  = st_wr_mask;
  assign eng_b.st_wr_mask  = st_wr_mask;
  assign eng_a.st_rd_valid = st_rd_valid;
  assign eng_b.st_rd_valid = st_rd_valid;
  assign eng_a.st_rd_ctx   = st_rd_ctx;
  assign eng_b.st_rd_ctx   = st_rd_ctx;
  assign eng_a.st_rd_addr  = st_rd_addr;
  assign eng_b.st_rd_addr  = st_rd_addr;
  assign eng_a.zeroize     = zeroize;
  assign eng_b.zeroize     = zeroize;

  // ENGINES
  msl_engine #(
      .WORD_BITS   (WORD_BITS),
      .LANES       (LANES),
      .CTX_ROWS    (CTX_ROWS),
      .SC_MAX_WORDS(SC_MAX_WORDS),
      .SMALL_SLOTS (SMALL_SLOTS),
      .LARGE_SLOTS (LARGE_SLOTS),
      .SMALL_WORDS (SMALL_WORDS),
      .MAX_WORDS   (MAX_WORDS)
  ) u_engine_a (
      .clk  (clk),
      .rst_n(rst_n),
      .eng  (eng_a)
  );

  msl_engine #(
      .WORD_BITS   (WORD_BITS),
      .LANES       (LANES),
      .CTX_ROWS    (CTX_ROWS),
      .SC_MAX_WORDS(SC_MAX_WORDS),
      .SMALL_SLOTS (SMALL_SLOTS),
      .LARGE_SLOTS (LARGE_SLOTS),
      .SMALL_WORDS (SMALL_WORDS),
      .MAX_WORDS   (MAX_WORDS)
  ) u_engine_b (
      .clk  (clk),
      .rst_n(rst_n),
      .eng  (eng_b)
  );

  // MITER
  `MSL_CT_BANKS(banks_a, u_engine_a, $clog2(CTX_ROWS))
  `MSL_CT_BANKS(banks_b, u_engine_b, $clog2(CTX_ROWS))

  always_comb begin
    if (rst_n)
      control_equal :
      assert ({`MSL_CT_CONTROL(u_engine_a), banks_a} == {`MSL_CT_CONTROL(u_engine_b), banks_b});
  end

  // NO COMPARE IN FLIGHT
  // The proof program makes no public compare, so the compare flag never rises. The
  // induction needs this said at every stage from fetch to the flag, because a compare
  // of free data would otherwise raise different flags in the two copies. Engine a is
  // enough, engine b follows by the relational invariant.
  always_comb begin
    if (rst_n) begin
      no_compare_fetched :
      assert (!(u_engine_a.u_seq.fetch_instr.kind == msl_ucode_pkg::UC_AS &&
                u_engine_a.u_seq.fetch_instr.op == 4'(AS_CMP)));
      no_compare_decoded :
      assert (!(u_engine_a.u_seq.decoded.instr.kind == msl_ucode_pkg::UC_AS &&
                u_engine_a.u_seq.decoded.instr.op == 4'(AS_CMP)));
      front_end_exclusive :
      assert (!(u_engine_a.u_addsub.cmd_started && u_engine_a.u_addsub.fe_fwd) &&
              !(u_engine_a.u_addsub.cmd_started && !u_engine_a.u_addsub.fe_busy) &&
              !(u_engine_a.u_addsub.fe_busy && u_engine_a.u_addsub.fe_clear) &&
              !(u_engine_a.u_addsub.next_valid && !u_engine_a.u_addsub.fe_busy &&
                !u_engine_a.u_addsub.fe_clear));
      no_compare_accepted :
      assert (!(u_engine_a.u_addsub.fe_busy && u_engine_a.u_addsub.cur.op == AS_CMP) &&
              !(u_engine_a.u_addsub.next_valid && u_engine_a.u_addsub.next_cmd.op == AS_CMP));
      no_compare_read :
      assert (!u_engine_a.u_addsub.m1_valid || u_engine_a.u_addsub.m1_item.writes);
      no_compare_launched :
      assert (!u_engine_a.u_addsub.m2_valid || u_engine_a.u_addsub.m2_item.writes);
      no_compare_result :
      assert (!u_engine_a.u_addsub.u_arith.s1_valid || u_engine_a.u_addsub.s1_item.writes);
      no_compare_flag : assert (!u_engine_a.as_if.flag_valid);
    end
  end

endmodule
