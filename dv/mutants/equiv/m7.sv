  // B-DONE INVARIANT
  // A slot's B-done flag is read only while the slot loads or runs, by the copy unit inside this
  // module and by the readers of its record. Both states are entered only through an allocation,
  // which writes the flag in both copies, so the reset value is never read.
  integer slot;
  always @* if (!init) begin
    for (slot = 0; slot < 14; slot = slot + 1) begin
      if (ref_slot_state[3*slot+:3] == 3'd1 || ref_slot_state[3*slot+:3] == 3'd2)
        assert (ref_slot_b_done[slot] == mut_slot_b_done[slot]);
    end
  end

  // RECORD LAYOUT
  // Tie the field offsets of the record relation to the registers, so that a change of the record
  // fails here instead of masking the wrong bit.
  integer field;
  always @* begin
    for (field = 0; field < 14; field = field + 1) begin
      assert (ref_slot_view[VIEW_BITS*field+VIEW_B_DONE] == ref_slot_b_done[field]);
      assert (mut_slot_view[VIEW_BITS*field+VIEW_B_DONE] == mut_slot_b_done[field]);
      assert (ref_slot_view[VIEW_BITS*field+VIEW_STATE+:3] == ref_slot_state[3*field+:3]);
    end
  end
