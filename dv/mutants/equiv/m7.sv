  // A slot's B-done flag is read only while the slot loads or runs, here and in the issue and copy
  // units. A slot enters both states only through an allocation, which writes the flag in both copies,
  // so the reset value is never read. Slot 0 is the most significant field of every flattened array.
  integer slot;
  always @* if (!init) begin
    for (slot = 0; slot < 14; slot = slot + 1) begin
      if (ref_slot_state[3*slot+:3] == 3'd1 || ref_slot_state[3*slot+:3] == 3'd2)
        assert (ref_slot_b_done[slot] == mut_slot_b_done[slot]);
    end
  end
