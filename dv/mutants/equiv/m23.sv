  // Stage 1 keeps the top carry of the carry-save row for an add or a canonicalization only
  // (modes 1 and 3). Reset and clear set the mode to pass, and a launch loads the mode and the
  // carry together, so the carry is read only after a launch has overwritten the reset value.
  always @* if (!init) begin
    if (ref_s1_mode == 3'd1 || ref_s1_mode == 3'd3) assert (ref_s1_csa_out == mut_s1_csa_out);
  end
