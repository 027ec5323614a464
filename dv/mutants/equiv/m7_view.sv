  // SLOT RECORD RELATION
  // The top proof asserts this and every reader proof assumes the same text. A record holds 118 bits
  // for ACC_ROW_BITS = 6, with the state in its top three bits and b_done at bit 25.
  localparam integer VIEW_BITS = 118;
  localparam integer VIEW_STATE = 115;
  localparam integer VIEW_B_DONE = 25;
  localparam integer VIEW_ABOVE = VIEW_BITS - VIEW_B_DONE - 1;
  integer record;
  always @* if (!init) begin
    for (record = 0; record < 14; record = record + 1) begin
      assert (ref_slot_view[VIEW_BITS*record+VIEW_B_DONE+1+:VIEW_ABOVE]
              == mut_slot_view[VIEW_BITS*record+VIEW_B_DONE+1+:VIEW_ABOVE]);
      assert (ref_slot_view[VIEW_BITS*record+:VIEW_B_DONE] == mut_slot_view[VIEW_BITS*record+:VIEW_B_DONE]);
      if (ref_slot_view[VIEW_BITS*record+VIEW_STATE+:3] == 3'd1
          || ref_slot_view[VIEW_BITS*record+VIEW_STATE+:3] == 3'd2)
        assert (ref_slot_view[VIEW_BITS*record+VIEW_B_DONE] == mut_slot_view[VIEW_BITS*record+VIEW_B_DONE]);
    end
  end
