  // The add/subtract unit never clears the arithmetic in a launch cycle (its own assertion clear_never_with_launch)
  always @* assume (!(clear && in_valid));
