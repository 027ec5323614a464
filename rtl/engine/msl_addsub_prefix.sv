// Carry into every segment of a wide sum from the segment carry-outs, in a Kogge-Stone tree
module msl_addsub_prefix #(
    parameter int unsigned WIDTH = 64
) (
    input  logic [WIDTH-1:0] generate_in,   // carry out with no carry in
    input  logic [WIDTH-1:0] propagate_in,  // carry out with a carry in
    input  logic             carry_in,
    output logic [  WIDTH:0] carry          // carry[i] into segment i, carry[WIDTH] out of the top
);

  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  logic [  LEVELS:0][WIDTH-1:0] group_generate;
  logic [LEVELS-1:0][WIDTH-1:0] group_propagate;

  // Segment 0 takes the carry in as its own generate term
  assign group_generate[0] = {
    generate_in[WIDTH-1:1], generate_in[0] || (propagate_in[0] && carry_in)
  };
  assign group_propagate[0] = {propagate_in[WIDTH-1:1], 1'b0};

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar i = 0; i < WIDTH; i++) begin : g_bit
      if (i >= (1 << level)) begin : g_merge
        assign group_generate[level+1][i] = group_generate[level][i] ||
            (group_propagate[level][i] && group_generate[level][i-(1<<level)]);
        if (level + 1 < LEVELS) begin : g_propagate
          assign group_propagate[level+1][i] = group_propagate[level][i] &&
              group_propagate[level][i-(1<<level)];
        end
      end else begin : g_pass
        assign group_generate[level+1][i] = group_generate[level][i];
        if (level + 1 < LEVELS) begin : g_propagate
          assign group_propagate[level+1][i] = group_propagate[level][i];
        end
      end
    end
  end

  assign carry = {group_generate[LEVELS], carry_in};

endmodule
