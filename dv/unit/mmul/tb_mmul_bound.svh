  // ===========================================================================
  // OUTPUT BOUND
  // ===========================================================================
  localparam int SHAPE_TOP_ONES = 0;
  localparam int SHAPE_TOP_BIT = 1;

  // registers that setup_registers fills with 0, 1 and 2N - 1, and the first free one
  localparam int REG_ZERO = 0;
  localparam int REG_ONE = 2;
  localparam int REG_TWICE_LESS_ONE = 6;
  localparam int REG_SCRATCH = 8;

  // odd modulus of exactly the given length, top word all ones or only its top bit set
  function automatic value_t shaped_modulus(input int bits, input int shape);
    int     words = (bits + WORD_BITS - 1) / WORD_BITS;
    int     top_bits = bits - (words - 1) * WORD_BITS;
    word_t  top;
    value_t modulus = mmul_new_zero();
    for (int word = 0; word < words - 1; word++) begin
      mmul_set_word(modulus, word, WORD_BITS, next_random());
    end
    if (shape == SHAPE_TOP_ONES) top = word_t'((65'd1 << top_bits) - 65'd1);
    else top = word_t'(65'd1 << (top_bits - 1));
    mmul_set_word(modulus, words - 1, WORD_BITS, 64'(top));
    mmul_set_word(modulus, 0, WORD_BITS, mmul_word(modulus, 0, WORD_BITS) | 64'd1);
    return modulus;
  endfunction

  // every pair of 0, 1 and 2N - 1, then dependent squarings from 2N - 1
  task automatic bound_edges(input string name, input int bits, input int shape,
                             input int squarings);
    int edges[3] = '{REG_ZERO, REG_ONE, REG_TWICE_LESS_ONE};
    int words = (bits + WORD_BITS - 1) / WORD_BITS;
    mmul_reset_values();
    size_words = words;
    load_modulus(0, shaped_modulus(bits, shape), words);
    moduli[1] = moduli[0];
    setup_registers(words, 1'b0);
    for (int a = 0; a < 3; a++) begin
      for (int b = a; b < 3; b++) issue_product(MUL_AB, 0, 0, edges[a], edges[b], REG_SCRATCH + b);
    end
    for (int index = 0; index < squarings; index++) begin
      int source = (index == 0) ? REG_TWICE_LESS_ONE : REG_SCRATCH + ((index - 1) % 4);
      issue_product(MUL_AB, 0, 0, source, source, REG_SCRATCH + (index % 4));
    end
    wait_records();
    check_records(name);
  endtask

  // products that fit a small slot, in random batches and at the edges
  task automatic bound_small_products();
    for (int words = 1; words <= SMALL_WORDS; words++) begin
      int bits = words * WORD_BITS;
      if ((words > 4) && (words != SMALL_WORDS)) continue;
      run_batch($sformatf("mmul-bound-small-%0d", bits), bits, 1'b0, 200, 40, 1'b0);
      run_batch($sformatf("mmul-bound-small-%0d-short", bits), bits, 1'b1, 200, 40, 1'b0);
      bound_edges($sformatf("mmul-bound-small-%0d-top-ones", bits), bits, SHAPE_TOP_ONES, 8);
      bound_edges($sformatf("mmul-bound-small-%0d-top-bit", bits), bits, SHAPE_TOP_BIT, 8);
    end
  endtask

  // edge moduli at the curve and RSA sizes that fit the largest slot
  task automatic bound_full_size();
    int bound_sizes[$] = '{256, 384, 521, 1024, 2048, 4096};
    stream_guard_ones = 0;
    stream_last_beats = 0;
    stream_guard_watch = 1'b1;
    foreach (bound_sizes[index]) begin
      int bits = bound_sizes[index];
      if ((bits + WORD_BITS - 1) / WORD_BITS > MAX_WORDS) continue;

      // Sizes above 521 bits are left to the 64-bit bench, because at 16-bit words they take
      // most of the run time.
      if ((WORD_BITS < 64) && (bits > 521)) continue;

      bound_edges($sformatf("mmul-bound-%0d-top-ones", bits), bits, SHAPE_TOP_ONES, 4);
      bound_edges($sformatf("mmul-bound-%0d-top-bit", bits), bits, SHAPE_TOP_BIT, 4);
    end
    stream_guard_watch = 1'b0;

    // A squaring from a producer result of 2^(64s) or more must have taken b_s from the pipe.
    // The start is built at four or more lanes only.
    if (LANES >= 8) begin
      if (stream_guard_ones == 0)
        $display("TEST mmul-bound-stream-guard FAIL no streamed start with b_s of one in %0d",
                 stream_last_beats);
      else
        $display("TEST mmul-bound-stream-guard PASS %0d of %0d streamed starts with b_s of one",
                 stream_guard_ones, stream_last_beats);
    end
  endtask
