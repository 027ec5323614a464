// One arithmetic engine: sequencer, multiplier, add/subtract unit, scalar unit and operand RAM
module msl_engine
  import msl_pkg::*;
#(
    parameter int unsigned WORD_BITS    = 64,
    parameter int unsigned LANES        = 8,
    parameter int unsigned CTX_ROWS     = CTX_WORDS / CTX_BANKS,  // operand RAM rows per bank
    parameter int unsigned SC_MAX_WORDS = 2048 / WORD_BITS,
    parameter int unsigned SMALL_SLOTS  = 12,
    parameter int unsigned LARGE_SLOTS  = 2,
    parameter int unsigned SMALL_WORDS  = 16,
    parameter int unsigned MAX_WORDS    = 64
) (
    input logic clk,
    input logic rst_n,
    msl_eng_if.engine eng
);

  // UNIT INTERFACES
  msl_unit_if #(.cmd_t(mul_cmd_t)) mul_if ();
  msl_unit_if #(.cmd_t(as_cmd_t)) as_if ();
  msl_unit_if #(.cmd_t(sc_cmd_t)) sc_if ();
  msl_ram_port_if #(.WORD_BITS(WORD_BITS)) mul_port ();
  msl_ram_port_if #(.WORD_BITS(WORD_BITS)) as_port ();
  msl_ram_port_if #(.WORD_BITS(WORD_BITS)) sc_port ();
  msl_fwd_if #(.WORD_BITS(WORD_BITS)) fwd_if ();
  msl_modc_if #(.WORD_BITS(WORD_BITS)) modc_if ();
  msl_digit_if digit_if ();

  logic unit_abort;
  logic ram_ctx;
  logic mul_idle;
  logic as_idle;
  logic sc_idle;
  logic run_ctx;
  logic busy;

  // SEQUENCER
  msl_seq u_seq (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx_ready  (eng.ctx_ready),
      .ctx_op     (eng.ctx_op),
      .ctx_size   (eng.ctx_size),
      .start      (eng.start),
      .start_ctx  (eng.start_ctx),
      .busy       (busy),
      .run_ctx    (run_ctx),
      .done       (eng.done),
      .done_ctx   (eng.done_ctx),
      .done_status(eng.done_status),
      .remaining  (eng.remaining),
      .abort      (eng.abort),
      .mul_if     (mul_if),
      .as_if      (as_if),
      .sc_if      (sc_if),
      .units_idle (mul_idle && as_idle && sc_idle),
      .unit_abort (unit_abort)
  );

  assign eng.busy    = busy;
  assign eng.run_ctx = run_ctx;

  // An idle engine owns neither context, but the operand RAM takes a single owner.
  // While idle it is pointed away from the context that staging uses this cycle.
  assign ram_ctx = busy ? run_ctx : (eng.st_rd_valid ? ~eng.st_rd_ctx : ~eng.st_wr_ctx);

  // ARITHMETIC UNITS
  msl_mmul #(
      .WORD_BITS  (WORD_BITS),
      .LANES      (LANES),
      .SMALL_SLOTS(SMALL_SLOTS),
      .LARGE_SLOTS(LARGE_SLOTS),
      .SMALL_WORDS(SMALL_WORDS),
      .MAX_WORDS  (MAX_WORDS)
  ) u_mmul (
      .clk  (clk),
      .rst_n(rst_n),
      .abort(unit_abort),
      .cmd  (mul_if),
      .ram  (mul_port),
      .fwd  (fwd_if),
      .modc (modc_if),
      .idle (mul_idle)
  );

  msl_addsub #(
      .WORD_BITS(WORD_BITS)
  ) u_addsub (
      .clk  (clk),
      .rst_n(rst_n),
      .abort(unit_abort),
      .cmd  (as_if),
      .ram  (as_port),
      .fwd  (fwd_if),
      .modc (modc_if),
      .digit(digit_if),
      .idle (as_idle)
  );

  msl_scalar #(
      .WORD_BITS(WORD_BITS),
      .MAX_WORDS(SC_MAX_WORDS)
  ) u_scalar (
      .clk  (clk),
      .rst_n(rst_n),
      .abort(unit_abort),
      .cmd  (sc_if),
      .ram  (sc_port),
      .digit(digit_if),
      .idle (sc_idle)
  );

  // OPERAND RAM
  msl_opram #(
      .WORD_BITS(WORD_BITS),
      .ROWS     (CTX_ROWS)
  ) u_opram (
      .clk         (clk),
      .rst_n       (rst_n),
      .engine_ctx  (ram_ctx),
      .mul_port    (mul_port),
      .as_port     (as_port),
      .sc_port     (sc_port),
      .st_wr_valid (eng.st_wr_valid),
      .st_wr_ctx   (eng.st_wr_ctx),
      .st_wr_addr  (eng.st_wr_addr),
      .st_wr_mask  (eng.st_wr_mask),
      .st_wr_data  (eng.st_wr_data),
      .st_rd_valid (eng.st_rd_valid),
      .st_rd_ctx   (eng.st_rd_ctx),
      .st_rd_addr  (eng.st_rd_addr),
      .st_rd_data  (eng.st_rd_data),
      .zeroize     (eng.zeroize),
      .zeroize_done(eng.zeroize_done)
  );

endmodule
