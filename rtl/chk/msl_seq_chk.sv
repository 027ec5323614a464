// Job timing, command handshakes and scoreboard checks for msl_seq
module msl_seq_chk
  import msl_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               busy,
    input logic                               done,
    input eng_status_e                        done_status,
    input logic        [  REMAINING_BITS-1:0] remaining,
    input logic                               abort,
    input logic                               aborted,
    input logic                               timed,
    input logic                               unit_abort,
    input logic                               state_run,
    input logic                               state_abort,
    input logic                               in_run,
    input logic                               in_abort,
    input logic        [                 2:0] cmd_valid,
    input logic        [                 2:0] cmd_ready,
    input mul_cmd_t                           mul_cmd,
    input as_cmd_t                            as_cmd,
    input sc_cmd_t                            sc_cmd,
    input logic                               issue,
    input logic        [        NUM_TAGS-1:0] tag_busy,
    input logic        [$clog2(NUM_TAGS)-1:0] next_tag,
    input logic                               stall,
    input logic        [                 1:0] stall_kind,
    input logic                               query_raw,
    input logic                               read_wait,
    input logic                               stall_war,
    input logic                               stall_waw,
    input logic                               stall_tag,
    input logic                               stall_flag
);

  // STATE COPIES
  state_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_run == state_run && in_abort == state_abort);

  // JOB TIMING
  done_at_program_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && timed && done_status != ENG_ABORTED |-> remaining == '0);

  no_run_past_program_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && timed && !aborted && !abort && remaining == '0 |-> done);

  remaining_zero_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> remaining == '0);

  done_is_a_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  // COMMAND HANDSHAKES
  for (genvar unit = 0; unit < 3; unit++) begin : g_unit
    command_held_until_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_valid[unit] && !cmd_ready[unit] && !abort |=> cmd_valid[unit] || unit_abort);
  end

  mul_command_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid[0] && !cmd_ready[0] && !abort |=> $stable(
      mul_cmd
  ) || unit_abort);

  as_command_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid[1] && !cmd_ready[1] && !abort |=> $stable(
      as_cmd
  ) || unit_abort);

  sc_command_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid[2] && !cmd_ready[2] && !abort |=> $stable(
      sc_cmd
  ) || unit_abort);

  // SCOREBOARD
  issue_to_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !tag_busy[next_tag]);

  nothing_in_flight_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !done |-> tag_busy == '0);


  // COVER POINTS
  // Scoreboard stalls of each unit, by cause
  logic mul_stall;
  logic as_stall;
  logic sc_stall;
  logic stall_raw;

  assign mul_stall = stall && (stall_kind == msl_ucode_pkg::UC_MUL);
  assign as_stall  = stall && (stall_kind == msl_ucode_pkg::UC_AS);
  assign sc_stall  = stall && (stall_kind == msl_ucode_pkg::UC_SC);
  assign stall_raw = query_raw || read_wait;

  mul_stall_read_after_write :
  cover property (@(posedge clk) disable iff (!rst_n) mul_stall && stall_raw);

  mul_stall_write_after_read :
  cover property (@(posedge clk) disable iff (!rst_n) mul_stall && stall_war);

  mul_stall_write_after_write :
  cover property (@(posedge clk) disable iff (!rst_n) mul_stall && stall_waw);

  addsub_stall_read_after_write :
  cover property (@(posedge clk) disable iff (!rst_n) as_stall && stall_raw);

  addsub_stall_write_after_read :
  cover property (@(posedge clk) disable iff (!rst_n) as_stall && stall_war);

  addsub_stall_write_after_write :
  cover property (@(posedge clk) disable iff (!rst_n) as_stall && stall_waw);

  scalar_stall_read_after_write :
  cover property (@(posedge clk) disable iff (!rst_n) sc_stall && stall_raw);

  scalar_stall_write_after_read :
  cover property (@(posedge clk) disable iff (!rst_n) sc_stall && stall_war);

  scalar_stall_write_after_write :
  cover property (@(posedge clk) disable iff (!rst_n) sc_stall && stall_waw);

  stall_on_busy_tag :
  cover property (@(posedge clk) disable iff (!rst_n) stall && stall_tag);

  stall_on_pending_flag :
  cover property (@(posedge clk) disable iff (!rst_n) stall && stall_flag);

endmodule

bind msl_seq msl_seq_chk #(
    .NUM_TAGS(NUM_TAGS)
) u_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy),
    .done(done),
    .done_status(done_status),
    .remaining(remaining),
    .abort(abort),
    .aborted(aborted),
    .timed(timed),
    .unit_abort(unit_abort),
    .state_run(state == JOB_RUN),
    .state_abort(state == JOB_ABORT),
    .in_run(in_run),
    .in_abort(in_abort),
    .cmd_valid({sc_if.valid, as_if.valid, mul_if.valid}),
    .cmd_ready({sc_if.ready, as_if.ready, mul_if.ready}),
    .mul_cmd(mul_if.cmd),
    .as_cmd(as_if.cmd),
    .sc_cmd(sc_if.cmd),
    .issue(issue),
    .tag_busy(tag_busy),
    .next_tag(next_tag),
    .stall(unit_op && hazard),
    .stall_kind(issue_kind),
    .query_raw(query_raw),
    .read_wait(|((issue_rd & ~(decoded.a_mask | decoded.b_mask) | issue_hold) & pending_wr)),
    .stall_war(|(issue_wr & locked)),
    .stall_waw(|(issue_wr & pending_wr)),
    .stall_tag(tag_busy[next_tag]),
    .stall_flag(issue_flag && flag_pending)
);
