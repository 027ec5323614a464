// Slot occupancy and decision order checks for msl_addsub_slots
module msl_addsub_slots_chk #(
    parameter int unsigned RESULT_SLOTS = 10,
    parameter int unsigned PTR_BITS = 4,
    parameter int unsigned COUNT_BITS = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    input logic                    reserve,
    input logic                    in_valid,
    input logic [RESULT_SLOTS-1:0] slot_full,
    input logic [RESULT_SLOTS-1:0] slot_decided,
    input logic [    PTR_BITS-1:0] fill_ptr,
    input logic [    PTR_BITS-1:0] drain_ptr,
    input logic [  COUNT_BITS-1:0] slots_used,
    input logic                    drain,
    input logic [RESULT_SLOTS-1:0] look_hit
);

  fill_into_empty_slot :
  assert property (@(posedge clk) disable iff (!rst_n || flush) in_valid |-> !slot_full[fill_ptr]);

  reserve_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      reserve |-> slots_used < COUNT_BITS'(RESULT_SLOTS));

  reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) slots_used <= COUNT_BITS'(RESULT_SLOTS));

  full_slots_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(slot_full) <= int'(slots_used));

  drain_decided :
  assert property (@(posedge clk) disable iff (!rst_n || flush) drain |-> slot_decided[drain_ptr]);

  // Passes decide in drain order, so nothing behind an undecided oldest slot is decided
  decisions_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      slot_full[drain_ptr] && !slot_decided[drain_ptr] |-> (slot_full & slot_decided) == '0);

  // The scoreboard lets one writer of a row be in flight at a time
  one_bypass_source :
  assert property (@(posedge clk) disable iff (!rst_n || flush) $onehot0(look_hit));

endmodule

bind msl_addsub_slots msl_addsub_slots_chk #(
    .RESULT_SLOTS(RESULT_SLOTS),
    .PTR_BITS(PTR_BITS),
    .COUNT_BITS(COUNT_BITS)
) u_msl_addsub_slots_chk (.*);
