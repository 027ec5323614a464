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

  localparam int unsigned LEVELS = level_count();

  // Each level reduces groups of three in place. A group's two results land at or below its
  // first input, so the loop never overwrites a term it has yet to read.
  always_comb begin
    logic        [WIDTH-1:0] terms    [INPUTS];
    logic        [WIDTH-1:0] term_x;
    logic        [WIDTH-1:0] term_y;
    logic        [WIDTH-1:0] term_z;
    logic        [WIDTH-2:0] majority;
    int unsigned             count;
    int unsigned             groups;

    for (int unsigned term = 0; term < INPUTS; term++) terms[term] = in_terms[term];
    count = INPUTS;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      groups = count / 3;
      for (int unsigned group = 0; group < INPUTS / 3; group++) begin
        if (group < groups) begin
          term_x = terms[3*group];
          term_y = terms[3*group+1];
          term_z = terms[3*group+2];
          majority = (term_x[WIDTH-2:0] & term_y[WIDTH-2:0]) | (term_x[WIDTH-2:0] & term_z[WIDTH-2:0])
              | (term_y[WIDTH-2:0] & term_z[WIDTH-2:0]);
          terms[2*group] = term_x ^ term_y ^ term_z;
          terms[2*group+1] = {majority, 1'b0};
        end
      end
      for (int unsigned rest = 0; rest < 2; rest++) begin
        if (rest < count - 3 * groups) terms[2*groups+rest] = terms[3*groups+rest];
      end
      count = 2 * groups + (count - 3 * groups);
    end

    for (int unsigned term = 0; term < OUTPUTS; term++) begin
      out_terms[term] = (term < count) ? terms[term] : '0;
    end
  end

endmodule
