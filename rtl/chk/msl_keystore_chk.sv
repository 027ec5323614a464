// Slot state, handshake and zeroization bound checks for msl_keystore
module msl_keystore_chk
  import msl_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic  [NUM_SLOTS-1:0]       slot_valid,
    input logic  [NUM_SLOTS-1:0]       slot_loading,
    input logic  [NUM_SLOTS-1:0]       zero_mark,
    input logic                        rsv_valid,
    input logic                        rsv_ready,
    input logic                        cp_valid,
    input logic                        cp_ready,
    input logic                        row_valid,
    input logic  [          7:0][63:0] row_data,
    input logic                        ld_done,
    input logic                        fn_valid,
    input logic  [NUM_FUNCS-1:0]       fn_funcs,
    input logic  [NUM_FUNCS-1:0]       fn_flr,
    input logic                        fn_all,
    input logic                        fn_ack,
    input logic  [NUM_FUNCS-1:0]       slot_owner  [NUM_SLOTS],
    input logic                        rsv_ok,
    input slot_t                       rsv_slot,
    input logic                        sweep_write,
    input slot_t                       sweep_slot,
    input logic  [          3:0]       sweep_row,
    input logic                        load_write,
    input slot_t                       load_slot
);

  localparam int unsigned ZEROIZE_BOUND = 512;

  logic [9:0] mark_age[NUM_SLOTS];

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_age
    always_ff @(posedge clk) begin
      if (!rst_n || !zero_mark[s]) mark_age[s] <= '0;
      else if (mark_age[s] != '1) mark_age[s] <= mark_age[s] + 10'd1;
    end

    zeroize_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n) mark_age[s] < 10'(ZEROIZE_BOUND));

    valid_not_loading :
    assert property (@(posedge clk) disable iff (!rst_n) !(slot_valid[s] && slot_loading[s]));

    marked_not_valid :
    assert property (@(posedge clk) disable iff (!rst_n) zero_mark[s] |-> !slot_valid[s]);
  end

  reserve_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_ready |-> rsv_valid);

  copy_grant_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cp_ready |-> cp_valid);

  // Slot data is seen on the row port only with row_valid
  row_data_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !row_valid |-> (row_data == '0));

  load_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ld_done |=> !ld_done);

  ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) fn_ack |-> fn_valid);

  ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fn_ack |=> !fn_ack);

  // ONE ACK PER SET
  logic fn_valid_q;
  logic fn_acked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fn_valid_q <= 1'b0;
      fn_acked   <= 1'b0;
    end else begin
      fn_valid_q <= fn_valid;
      if (!fn_valid) fn_acked <= 1'b0;
      else if (fn_ack) fn_acked <= 1'b1;
    end
  end

  ack_once_per_set :
  assert property (@(posedge clk) disable iff (!rst_n) fn_ack |-> !fn_acked);

  // SLOTS OF THE SET CLEARED BY THE ACK
  // The slots that an FLR of the set must clear are taken when the set
  // arrives. Every row of such a slot must hold zeros at the ack. A row holds
  // zeros once the sweep has written it and no load has written the slot
  // since, so rows swept before the set arrived count too (a set that meets
  // the sweep after reset). A slot reserved again after the set arrived has a
  // new owner, and a load may already be writing it, so it is no longer
  // followed.
  localparam int unsigned GROUP_ROWS = SLOT_WORDS / 8 / 4;

  logic [ NUM_SLOTS-1:0] set_hit;
  logic [ NUM_SLOTS-1:0] follow;
  logic [GROUP_ROWS-1:0] rows_zero[NUM_SLOTS];

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_set
    assign set_hit[s] = fn_all || |(slot_owner[s] & fn_funcs & fn_flr);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        follow[s]    <= 1'b0;
        rows_zero[s] <= '0;
      end else begin
        if (fn_valid && !fn_valid_q) begin
          follow[s] <= set_hit[s];
        end else if (!fn_valid || (rsv_ready && rsv_ok && (rsv_slot == slot_t'(s)))) begin
          follow[s] <= 1'b0;
        end
        if (sweep_write && (sweep_slot == slot_t'(s))) rows_zero[s][sweep_row] <= 1'b1;
        if (load_write && (load_slot == slot_t'(s))) rows_zero[s] <= '0;
      end
    end

    slot_of_set_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        fn_ack && follow[s] |-> !slot_valid[s] && !slot_loading[s] && !zero_mark[s] && (&rows_zero[s]));
  end

endmodule

bind msl_keystore msl_keystore_chk u_msl_keystore_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_valid  (slot_valid),
    .slot_loading(slot_loading),
    .zero_mark   (zero_mark),
    .rsv_valid   (key.rsv_valid),
    .rsv_ready   (key.rsv_ready),
    .cp_valid    (key.cp_valid),
    .cp_ready    (key.cp_ready),
    .row_valid   (key.row_valid),
    .row_data    (key.row_data),
    .ld_done     (key.ld_done),
    .fn_valid    (fnrst.valid),
    .fn_funcs    (fnrst.funcs),
    .fn_flr      (fnrst.flr),
    .fn_all      (fnrst.all),
    .fn_ack      (fnrst.ack),
    .slot_owner  (slot_owner),
    .rsv_ok      (key.rsv_ok),
    .rsv_slot    (key.rsv_slot),
    .sweep_write (sweep_write),
    .sweep_slot  (sweep_slot),
    .sweep_row   (sweep_row),
    .load_write  (load_write),
    .load_slot   (buf_slot)
);
