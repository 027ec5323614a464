// Parallel-prefix adder of two words, sum modulo 2^WIDTH
module msl_mmul_add #(
    parameter int unsigned WIDTH = 64
) (
    input  logic [WIDTH-1:0] in_x,
    input  logic [WIDTH-1:0] in_y,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned LEVELS = $clog2(WIDTH);

  // Kogge-Stone carries: log2(WIDTH) levels of generate and propagate, because a ripple carry
  // across the word does not fit in a cycle beside the trees that feed it
  always_comb begin
    logic        [WIDTH-1:0] generate_bits;
    logic        [WIDTH-1:0] propagate_bits;
    int unsigned             span;

    generate_bits  = in_x & in_y;
    propagate_bits = in_x ^ in_y;
    span           = 1;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      generate_bits  = generate_bits | (propagate_bits & (generate_bits << span));
      propagate_bits = propagate_bits & (propagate_bits << span);
      span           = span * 2;
    end
    sum = (in_x ^ in_y) ^ {generate_bits[WIDTH-2:0], 1'b0};
  end

endmodule
