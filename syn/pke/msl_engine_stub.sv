// Synthesis stand-in for the engine that keeps the dispatcher's engine-side logic alive
module msl_engine
  import msl_pkg::*;
#(
    parameter int unsigned WORD_BITS = 64,
    parameter int unsigned LANES     = 8
) (
    input logic             clk,
    input logic             rst_n,
          msl_eng_if.engine eng
);

  logic [WORD_BITS-1:0] mix;

  always_ff @(posedge clk) begin
    mix <= {mix[WORD_BITS-2:0], mix[WORD_BITS-1]} ^ eng.st_wr_data[0] ^ eng.st_wr_data[CTX_BANKS-1]
        ^ WORD_BITS'(eng.st_wr_addr) ^ WORD_BITS'(eng.st_rd_addr)
        ^ WORD_BITS'({eng.ctx_ready, eng.ctx_op[0], eng.ctx_op[1], eng.ctx_size[0], eng.ctx_size[1],
                      eng.abort, eng.st_wr_valid, eng.st_wr_ctx, eng.st_wr_mask, eng.st_rd_valid,
                      eng.st_rd_ctx, eng.zeroize});
  end

  always_ff @(posedge clk) begin
    eng.start        <= mix[0];
    eng.start_ctx    <= mix[1];
    eng.busy         <= mix[2];
    eng.run_ctx      <= mix[3];
    eng.done         <= mix[4];
    eng.done_ctx     <= mix[5];
    eng.done_status  <= eng_status_e'(mix[8:6]);
    eng.remaining    <= REMAINING_BITS'(mix[33:14]);
    eng.zeroize_done <= mix[42:41];
    for (int bank = 0; bank < CTX_BANKS; bank++) eng.st_rd_data[bank] <= mix ^ WORD_BITS'(bank);
  end

endmodule
