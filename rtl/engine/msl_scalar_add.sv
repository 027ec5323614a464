// Parallel-prefix adder of two words for the scalar unit, with the carry out
module msl_scalar_add #(
    parameter int unsigned WIDTH = 64
) (
    input  logic [WIDTH-1:0] in_x,
    input  logic [WIDTH-1:0] in_y,
    output logic [  WIDTH:0] sum
);

  localparam int unsigned LEVELS = $clog2(WIDTH);

  // Kogge-Stone carries, because a ripple carry across a word does not fit in the cycle
  always_comb begin
    logic        [WIDTH-1:0] generate_bits;
    logic        [WIDTH-1:0] propagate_bits;
    logic        [WIDTH-1:0] next_generate;
    logic        [WIDTH-1:0] next_propagate;
    int unsigned             span;

    generate_bits  = in_x & in_y;
    propagate_bits = in_x ^ in_y;
    span           = 1;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      next_generate  = generate_bits;
      next_propagate = propagate_bits;
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (bit_index >= span) begin
          next_generate[bit_index] = generate_bits[bit_index]
              | (propagate_bits[bit_index] & generate_bits[bit_index-span]);
          next_propagate[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-span];
        end
      end
      generate_bits  = next_generate;
      propagate_bits = next_propagate;
      span           = span * 2;
    end
    sum = {generate_bits[WIDTH-1], (in_x ^ in_y) ^ {generate_bits[WIDTH-2:0], 1'b0}};
  end

endmodule
