  // A slot's B-done flag is read only while the slot loads, or forwards into B. Reset and clear
  // leave every slot free with no B forward, and the allocation writes the flag in both copies,
  // so the reset value is never read. A row arrival or a last copy sets it in both copies alike.
  integer slot;
  always @* if (!init) begin
    for (slot = 0; slot < 14; slot = slot + 1) begin
      if (!(ref_slot_state[3*slot+:3] == 3'd0 && !ref_slot_b_fwd[slot]))
        assert (ref_slot_b_done[slot] == mut_slot_b_done[slot]);
    end
  end
