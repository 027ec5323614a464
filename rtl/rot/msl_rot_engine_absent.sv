// Engine port of the dispatcher left without an engine: never idle, never zeroized, so never chosen
module msl_rot_engine_absent (
    msl_eng_if.engine eng
);

  // A context that never reports its zeroization stays out of the free pool
  assign eng.start        = 1'b0;
  assign eng.start_ctx    = 1'b0;
  assign eng.busy         = 1'b0;
  assign eng.run_ctx      = 1'b0;
  assign eng.done         = 1'b0;
  assign eng.done_ctx     = 1'b0;
  assign eng.done_status  = msl_pkg::ENG_OK;
  assign eng.remaining    = '0;
  assign eng.st_rd_data   = '0;
  assign eng.zeroize_done = '0;

endmodule
