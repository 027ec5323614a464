// Quotient path between registers, as the multiplier surrounds it, for timing on its own
module msl_mmul_quot_syn #(
    parameter int unsigned WORD_BITS = 64
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic [WORD_BITS+4:0] window_sum      [3],
    input  logic [WORD_BITS+4:0] window_carry    [3],
    input  logic                 window_below,
    input  logic [WORD_BITS-1:0] n_prime         [2],
    input  logic                 modulus_entry,
    input  logic [WORD_BITS-1:0] a_word,
    input  logic [WORD_BITS-1:0] c_word,
    input  logic                 digit_valid,
    input  logic [          3:0] digit_slot,
    input  logic [          3:0] issue_slot,
    input  logic                 issue_later_beat,
    input  logic [WORD_BITS-1:0] held_m,
    input  logic [WORD_BITS-1:0] slot_m,
    output logic [WORD_BITS-1:0] lane_m
);

  localparam int unsigned ACC_BITS = WORD_BITS + 5;

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [ACC_BITS-1:0] acc_t;

  acc_t        window_sum_q  [3];
  acc_t        window_carry_q[3];
  logic        below_q;
  word_t       n_prime_q     [2];
  logic        entry_q;
  word_t       a_word_q;
  word_t       c_word_q;
  logic        digit_valid_q;
  logic  [3:0] digit_slot_q;
  logic  [3:0] issue_slot_q;
  logic        later_beat_q;
  word_t       held_m_q;
  word_t       slot_m_q;
  word_t       t0_sum;
  word_t       t0_carry;
  word_t       a_times_c;
  word_t       quotient;

  // LAUNCH REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned word = 0; word < 3; word++) begin
        window_sum_q[word]   <= '0;
        window_carry_q[word] <= '0;
      end
      below_q       <= 1'b0;
      n_prime_q[0]  <= '0;
      n_prime_q[1]  <= '0;
      entry_q       <= 1'b0;
      a_word_q      <= '0;
      c_word_q      <= '0;
      digit_valid_q <= 1'b0;
      digit_slot_q  <= '0;
      issue_slot_q  <= '0;
      later_beat_q  <= 1'b0;
      held_m_q      <= '0;
      slot_m_q      <= '0;
    end else begin
      window_sum_q   <= window_sum;
      window_carry_q <= window_carry;
      below_q        <= window_below;
      n_prime_q      <= n_prime;
      entry_q        <= modulus_entry;
      a_word_q       <= a_word;
      c_word_q       <= c_word;
      digit_valid_q  <= digit_valid;
      digit_slot_q   <= digit_slot;
      issue_slot_q   <= issue_slot;
      later_beat_q   <= issue_later_beat;
      held_m_q       <= held_m;
      slot_m_q       <= slot_m;
    end
  end

  // t_0 OF THE NEXT FRAME
  msl_mmul_t0 #(
      .WORD_BITS(WORD_BITS),
      .ACC_BITS (ACC_BITS)
  ) u_t0 (
      .win_sum  (window_sum_q),
      .win_carry(window_carry_q),
      .below    (below_q),
      .t0_sum   (t0_sum),
      .t0_carry (t0_carry)
  );

  // a * c ON ITS OWN LOW MULTIPLIER
  msl_mmul_low #(
      .WORD_BITS(WORD_BITS)
  ) u_a_times_c (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .op_x   (a_word_q),
      .op_y   (c_word_q),
      .product(a_times_c)
  );

  msl_mmul_quot #(
      .WORD_BITS(WORD_BITS)
  ) u_quot (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .t0_sum   (t0_sum),
      .t0_carry (t0_carry),
      .n_prime  (n_prime_q[entry_q]),
      .a_times_c(a_times_c),
      .quotient (quotient)
  );

  // SELECT INTO THE LANE REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_m <= '0;
    end else begin
      lane_m <= later_beat_q ? held_m_q
          : (digit_valid_q && (digit_slot_q == issue_slot_q)) ? quotient : slot_m_q;
    end
  end

endmodule
