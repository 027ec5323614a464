  // Each copy sees its own B-done flags, equal in every slot that loads or runs
  integer slot;
  always @* begin
    for (slot = 0; slot < 14; slot = slot + 1) begin
      if (slot_state[3*slot+:3] == 3'd1 || slot_state[3*slot+:3] == 3'd2)
        assume (ref_slot_b_done[slot] == mut_slot_b_done[slot]);
    end
  end
