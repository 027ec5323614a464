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

  // Slot protocol of msl_mmul, assumed here and not proved: the issue, resolve and drain
  // units name only slots that hold a product, never a free one. Slot 0 is the most
  // significant field of the flattened state array.
  always @* if (!init && rst_n && !clear) begin
    if (pick_valid) assume (ref_slot_state[3*(13-pick_slot)+:3] != 3'd0);
    if (res_done) assume (ref_slot_state[3*(13-res_done_slot)+:3] != 3'd0);
    if (drain_done) assume (ref_slot_state[3*(13-drain_done_slot)+:3] != 3'd0);
  end
