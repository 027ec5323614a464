// Carry-save reduction tree of equal-width terms
module msl_mmul_csa #(
    parameter int unsigned WIDTH   = 64,
    parameter int unsigned INPUTS  = 3,
    parameter int unsigned OUTPUTS = 2
) (
    input  logic [WIDTH-1:0] in_terms [ INPUTS],
    output logic [WIDTH-1:0] out_terms[OUTPUTS]
);

  function automatic int unsigned reduce_once(input int unsigned count);
    return (count <= OUTPUTS) ? count : 2 * (count / 3) + (count % 3);
  endfunction

  function automatic int unsigned level_count();
    int unsigned count;
    int unsigned levels;
    count  = INPUTS;
    levels = 0;
    while (count > OUTPUTS) begin
      count  = reduce_once(count);
      levels = levels + 1;
    end
    return levels;
  endfunction

  function automatic int unsigned count_after(input int unsigned levels);
    int unsigned count;
    count = INPUTS;
    for (int unsigned level = 0; level < levels; level++) count = reduce_once(count);
    return count;
  endfunction

  localparam int unsigned LEVELS = level_count();

  typedef logic [WIDTH-1:0] term_t;

  // The levels are generated rather than looped, so a simulator that keeps loops rolled still
  // evaluates each full adder row as straight-line code. Each level reduces groups of three
  // and passes the one or two terms left over.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = count_after(level);

    term_t terms[COUNT];

    if (level == 0) begin : g_inputs
      for (genvar term = 0; term < COUNT; term++) begin : g_term
        assign terms[term] = in_terms[term];
      end
    end else begin : g_reduce
      localparam int unsigned ABOVE = count_after(level - 1);
      localparam int unsigned GROUPS = ABOVE / 3;

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        term_t term_x;
        term_t term_y;
        term_t term_z;

        assign term_x = g_level[level-1].terms[3*group];
        assign term_y = g_level[level-1].terms[3*group+1];
        assign term_z = g_level[level-1].terms[3*group+2];
        assign terms[2*group] = term_x ^ term_y ^ term_z;
        assign terms[2*group+1] = {
          (term_x[WIDTH-2:0] & term_y[WIDTH-2:0]) | (term_x[WIDTH-2:0] & term_z[WIDTH-2:0])
              | (term_y[WIDTH-2:0] & term_z[WIDTH-2:0]),
          1'b0
        };
      end

      for (genvar rest = 0; rest < ABOVE - 3 * GROUPS; rest++) begin : g_rest
        assign terms[2*GROUPS+rest] = g_level[level-1].terms[3*GROUPS+rest];
      end
    end
  end

  for (genvar term = 0; term < OUTPUTS; term++) begin : g_output
    if (term < count_after(LEVELS)) begin : g_term
      assign out_terms[term] = g_level[LEVELS].terms[term];
    end else begin : g_zero
      assign out_terms[term] = '0;
    end
  end

endmodule
