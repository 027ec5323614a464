// Control and handshake signals of one msl_engine instance, packed for the miter
`ifndef MSL_CT_BUNDLE_SVH
`define MSL_CT_BUNDLE_SVH

// Widths of the gated fields
`define MSL_CT_FWD_BITS ($bits(msl_pkg::mul_cmd_t) + 5)
`define MSL_CT_ACCESS_BITS (msl_pkg::CTX_ADDR_BITS + msl_pkg::CTX_BANKS)

// Job control, sequencer fetch and issue, unit handshakes and scoreboard events,
// digit and forwarding handshakes, modulus cache reads and the RAM ports with grants
`define MSL_CT_CONTROL(E) { \
    E.u_seq.start, E.u_seq.start_ctx, E.busy, E.run_ctx, E.u_seq.done, E.u_seq.done_ctx, \
    E.u_seq.done_status, E.u_seq.remaining, E.u_opram.zeroize_done, \
    E.u_seq.state, E.u_seq.pc, E.u_seq.fetch_valid, E.u_seq.decode_valid, \
    E.u_seq.hazard, E.u_seq.can_issue, E.u_seq.issue, E.u_seq.unit_ready, E.u_seq.advance, \
    E.u_seq.ctl_done, E.u_seq.redirect, E.u_seq.next_tag, E.u_seq.pending_wr, E.u_seq.locked, \
    E.u_seq.tag_busy, E.u_seq.flag_pending, E.u_seq.all_idle, E.u_seq.scrub_step, \
    E.unit_abort, E.mul_idle, E.as_idle, E.sc_idle, \
    `MSL_CT_UNIT(E.mul_if, msl_pkg::mul_cmd_t), `MSL_CT_UNIT(E.as_if, msl_pkg::as_cmd_t), \
    `MSL_CT_UNIT(E.sc_if, msl_pkg::sc_cmd_t), \
    E.as_if.flag_valid, E.as_if.flag_valid ? E.as_if.flag : 1'b0, \
    E.digit_if.valid, E.digit_if.ready, \
    E.fwd_if.valid, E.fwd_if.ready, \
    E.fwd_if.valid ? {E.fwd_if.cmd, E.fwd_if.beat, E.fwd_if.last} : (`MSL_CT_FWD_BITS)'(0), \
    E.modc_if.rd_valid, E.modc_if.rd_valid ? {E.modc_if.mod_sel, E.modc_if.slice} : 5'(0), \
    `MSL_CT_PORT(E.mul_port), `MSL_CT_PORT(E.as_port), `MSL_CT_PORT(E.sc_port), \
    E.ram_ctx \
}

// A field counts only while its valid or request is asserted
`define MSL_CT_UNIT(U, T) \
    U.valid, U.ready, U.valid ? U.cmd : T'(0), U.rel_valid, \
    U.rel_valid ? U.rel_tag : msl_pkg::tag_t'(0), U.wb_valid, U.wb_valid ? U.wb_tag : msl_pkg::tag_t'(0)

`define MSL_CT_PORT(P) \
    P.rd_req, P.rd_req ? {P.rd_addr, P.rd_mask} : (`MSL_CT_ACCESS_BITS)'(0), P.rd_gnt, \
    P.wr_req, P.wr_req ? {P.wr_addr, P.wr_mask} : (`MSL_CT_ACCESS_BITS)'(0), P.wr_gnt

// Enables and rows of every operand RAM bank, one field per context and bank
`define MSL_CT_BANKS(NAME, E, ROW_BITS) \
  logic [msl_pkg::NUM_CTX-1:0][msl_pkg::CTX_BANKS-1:0][2*(ROW_BITS)+1:0] NAME; \
  for (genvar c = 0; c < msl_pkg::NUM_CTX; c++) begin : g_``NAME``_ctx \
    for (genvar b = 0; b < msl_pkg::CTX_BANKS; b++) begin : g_bank \
      assign NAME[c][b] = { \
          E.u_opram.bank_rd_en[c][b], E.u_opram.bank_rd_en[c][b] ? E.u_opram.bank_rd_row[c][b] : (ROW_BITS)'(0), \
          E.u_opram.bank_wr_en[c][b], E.u_opram.bank_wr_en[c][b] ? E.u_opram.bank_wr_row[c][b] : (ROW_BITS)'(0)}; \
    end \
  end

`endif
