// Copies of a finished producer's result rows into a dependent product's operand rows
module msl_mmul_copy #(
    parameter int unsigned WORD_BITS    = 64,
    parameter int unsigned SLOTS        = 14,
    parameter int unsigned SLOT_ID_BITS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input msl_mmul_pkg::slot_state_e                    slot_state [SLOTS],
    input msl_pkg::mul_cmd_t                            slot_cmd   [SLOTS],
    input logic                      [             3:0] slot_rows  [SLOTS],
    input logic                                         slot_a_fwd [SLOTS],
    input logic                                         slot_b_fwd [SLOTS],
    input logic                      [SLOT_ID_BITS-1:0] slot_a_src [SLOTS],
    input logic                      [SLOT_ID_BITS-1:0] slot_b_src [SLOTS],
    input logic                                         slot_a_done[SLOTS],
    input logic                                         slot_b_done[SLOTS],
    input logic                      [             3:0] slot_result[SLOTS],  // rows resolved

    // a loaded B row takes the B store first
    input logic arrive_b,

    // producer row, data in the same cycle
    input logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] read_data,

    output logic [SLOT_ID_BITS-1:0] dst,
    output logic [SLOT_ID_BITS-1:0] src,
    output logic                    to_a,
    output logic                    to_b,
    output logic [             3:0] row,
    output logic                    last,
    output logic                    guard_row,
    output logic                    guard_bit,
    output logic                    write
);

  import msl_mmul_pkg::*;

  typedef logic [SLOT_ID_BITS-1:0] slot_t;

  logic  active;
  logic  pick;
  slot_t pick_dst;
  slot_t pick_src;
  logic  pick_a;
  logic  pick_b;
  logic  stall;

  // A copy starts with the producer's first resolved row and follows the resolve pipe row by
  // row. Both operands of a square come from one producer and are copied together.
  always_comb begin
    pick = 1'b0;
    pick_dst = '0;
    pick_src = '0;
    pick_a = 1'b0;
    pick_b = 1'b0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      logic want_a;
      logic want_b;
      want_a = slot_a_fwd[slot] && !slot_a_done[slot] && (slot_result[slot_a_src[slot]] != '0);
      want_b = slot_b_fwd[slot] && !slot_b_done[slot] && (slot_result[slot_b_src[slot]] != '0);
      if ((slot_state[slot] == SLOT_LOAD) && (want_a || want_b)) begin
        pick = 1'b1;
        pick_dst = slot_t'(slot);
        pick_src = want_a ? slot_a_src[slot] : slot_b_src[slot];
        pick_a = want_a;
        pick_b = want_b && (!want_a || (slot_b_src[slot] == slot_a_src[slot]));
      end
    end
    last = (row == slot_rows[dst] - 4'd1);
    guard_row = (row == slot_cmd[dst].words[6:3]);
    guard_bit = read_data[slot_cmd[dst].words[2:0]][0];
    stall = (arrive_b && to_b) || ((row >= slot_result[src])
        && (slot_state[src] != SLOT_DONE) && (slot_state[src] != SLOT_HOLD));
    write = active && !stall;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active <= 1'b0;
      dst    <= '0;
      src    <= '0;
      to_a   <= 1'b0;
      to_b   <= 1'b0;
      row    <= '0;
    end else if (active) begin
      if (!stall) begin
        row <= row + 4'd1;
        if (last) active <= 1'b0;
      end
    end else if (pick) begin
      active <= 1'b1;
      dst    <= pick_dst;
      src    <= pick_src;
      to_a   <= pick_a;
      to_b   <= pick_b;
      row    <= '0;
    end
  end

endmodule
