// Command, digit token, product beat and residue checks for msl_addsub
module msl_addsub_chk
  import msl_pkg::*;
#(
    parameter int unsigned RESULT_SLOTS = 10
) (
    input logic          clk,
    input logic          rst_n,
    input logic          abort,
    input logic          idle,
    input logic          accept,
    /* verilator lint_off UNUSEDSIGNAL */
    input as_cmd_t       new_cmd,      // op and word count only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          fe_busy,
    input logic          fe_fwd,
    input logic          cmd_started,
    input logic          fe_clear,
    input logic          dig_take,
    input logic          fwd_take,
    input logic    [3:0] fwd_beat,
    input logic          fwd_last,
    input logic          clear_now,
    input logic          launch,

    // secret state is zero
    input logic operands_zero,
    input logic digit_zero,
    input logic sums_zero,
    input logic results_zero
);

  // COMMANDS
  // A value and its guard word fit in the nine slices the result slots can hold
  command_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && new_cmd.op != AS_CLEAR |-> new_cmd.words != '0 &&
      int'(new_cmd.words) + 1 <= (RESULT_SLOTS - 1) * CTX_BANKS);

  // A queued command may wait at the head while a product stream finishes
  one_front_end_mode :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {fe_busy, fe_clear}
  ) <= 1 && $countones(
      {fe_busy && cmd_started, fe_fwd, fe_clear}
  ) <= 1);

  // A clear waits for an empty pipeline, so it never resets the arithmetic's
  // first stage in a cycle that loads it, and no reset value reaches a decision
  clear_never_with_launch :
  assert property (@(posedge clk) disable iff (!rst_n) clear_now |-> !launch);

  // DIGIT TOKENS
  // Every select and scan takes exactly one token, and two may be queued
  logic [1:0] tokens_owed;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) tokens_owed <= '0;
    else
      tokens_owed <= tokens_owed + 2'(accept && new_cmd.op inside {AS_SEL, AS_SCAN}) - 2'(dig_take);
  end

  token_for_command :
  assert property (@(posedge clk) disable iff (!rst_n || abort) dig_take |-> tokens_owed != '0);

  no_token_owed_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> tokens_owed == '0);

  // PRODUCT BEATS
  // The beats of a product come in order from beat zero
  logic [3:0] beat_expected;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) beat_expected <= '0;
    else if (fwd_take) beat_expected <= fwd_last ? '0 : fwd_beat + 4'd1;
  end

  beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      fwd_take |-> fwd_beat == beat_expected);

  // RESIDUE
  // The clear at the end of every job and an abort (FLR, tamper or a failed
  // job) both leave no operand, digit, sum or result.
  logic wipe;

  assign wipe = clear_now || abort;

  wipe_leaves_no_operand :
  assert property (@(posedge clk) disable iff (!rst_n) wipe |=> operands_zero);

  wipe_leaves_no_digit :
  assert property (@(posedge clk) disable iff (!rst_n) wipe |=> digit_zero);

  wipe_leaves_no_sum :
  assert property (@(posedge clk) disable iff (!rst_n) wipe |=> sums_zero);

  wipe_leaves_no_result :
  assert property (@(posedge clk) disable iff (!rst_n) wipe |=> results_zero);

endmodule

bind msl_addsub msl_addsub_chk #(
    .RESULT_SLOTS(RESULT_SLOTS)
) u_msl_addsub_chk (
    .abort(abort_q),
    .operands_zero(!(|{fwd_data, m1_beat, m2_beat, bypass_data, a_hold, scan_hold})),
    .digit_zero(dig_q == '0 && !dig_bit_q && m1_item == '0 && m2_item == '0 && s1_item == '0),
    .sums_zero(!(|{
      u_arith.p_sum0,
      u_arith.p_sum1,
      u_arith.q_sum0,
      u_arith.q_sum1,
      u_arith.p_cout0,
      u_arith.p_cout1,
      u_arith.q_cout0,
      u_arith.q_cout1,
      u_arith.p_carry_q,
      u_arith.q_carry_q,
      u_arith.n_top_q,
      u_arith.csa_top_q,
      u_arith.nonzero_q,
      u_arith.s1_csa_out,
      u_arith.s1_nonzero,
      u_arith.s1_neg_sel
    })),
    .results_zero(!(|{u_slots.slot_p, u_slots.slot_q, u_slots.slot_take})),
    .*
);
