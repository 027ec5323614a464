// Two-candidate slice arithmetic of the add/subtract unit, carries resolved over two stages
module msl_addsub_arith
  import msl_addsub_pkg::*;
#(
    parameter int unsigned WORD_BITS = 64,
    parameter int unsigned LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic clear,

    input logic                         in_valid,
    input arith_e                       in_mode,
    input logic                         in_first,
    input logic                         in_last,
    input logic                         in_neg_sel,  // negative digit, not infinity
    input logic   [LANES*WORD_BITS-1:0] in_a,
    input logic   [LANES*WORD_BITS-1:0] in_b,
    input logic   [LANES*WORD_BITS-1:0] in_n,

    output logic                       out_valid,
    output logic                       out_last,
    output logic [LANES*WORD_BITS-1:0] out_p,
    output logic [LANES*WORD_BITS-1:0] out_q,
    output logic                       out_decision  // on the last slice: take out_q
);

  localparam int unsigned SLICE_BITS = LANES * WORD_BITS;
  localparam int unsigned SEG_BITS = (WORD_BITS >= 8) ? 8 : WORD_BITS;
  localparam int unsigned SEGS = SLICE_BITS / SEG_BITS;

  typedef logic [SLICE_BITS-1:0] slice_t;

  // STAGE 1 OPERANDS
  // P = a + p_y + carry in and Q = q_x + p_y + q_z + 1, where the three Q inputs are
  // folded by a carry-save row. Inactive lanes are zero on input, so their
  // inverted words are all ones and carry the top carry through unchanged.
  // The mode is decoded into separate controls, so that no bit waits on two
  // wide selects in a row behind the late operand ports.
  logic   use_n;
  logic   z_invert;
  logic   b_used;
  logic   b_invert;
  logic   a_invert;
  slice_t two_n;
  slice_t p_y;
  slice_t q_x;
  slice_t q_z;
  slice_t csa_sum;
  slice_t csa_carry;
  slice_t csa_shift;
  logic   n_top_q;
  logic   csa_top_q;
  logic   nonzero_q;
  logic   nonzero;

  always_comb begin
    use_n     = (in_mode == AR_CANON);
    z_invert  = (in_mode == AR_ADD || in_mode == AR_CANON);
    b_used    = (in_mode == AR_ADD || in_mode == AR_SUB || in_mode == AR_CMP);
    b_invert  = (in_mode == AR_SUB || in_mode == AR_CMP);
    a_invert  = (in_mode == AR_NEG);
    two_n     = {in_n[SLICE_BITS-2:0], in_first ? 1'b0 : n_top_q};
    p_y       = (in_b & {SLICE_BITS{b_used}}) ^ {SLICE_BITS{b_invert}};
    q_x       = in_a ^ {SLICE_BITS{a_invert}};
    q_z       = (use_n ? in_n : two_n) ^ {SLICE_BITS{z_invert}};
    csa_sum   = q_x ^ p_y ^ q_z;
    csa_carry = (q_x & p_y) | (q_x & q_z) | (p_y & q_z);
    csa_shift = {csa_carry[SLICE_BITS-2:0], in_first ? 1'b1 : csa_top_q};
    nonzero   = (in_a != '0) || (!in_first && nonzero_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      n_top_q   <= 1'b0;
      csa_top_q <= 1'b0;
      nonzero_q <= 1'b0;
    end else if (in_valid) begin
      n_top_q   <= in_n[SLICE_BITS-1];
      csa_top_q <= csa_carry[SLICE_BITS-1];
      nonzero_q <= nonzero;
    end
  end

  // STAGE 1 SEGMENT SUMS WITH AND WITHOUT A CARRY IN
  slice_t            p_sum0;
  slice_t            p_sum1;
  logic   [SEGS-1:0] p_cout0;
  logic   [SEGS-1:0] p_cout1;
  slice_t            q_sum0;
  slice_t            q_sum1;
  logic   [SEGS-1:0] q_cout0;
  logic   [SEGS-1:0] q_cout1;
  logic              s1_valid;
  arith_e            s1_mode;
  logic              s1_first;
  logic              s1_last;
  logic              s1_csa_out;
  logic              s1_nonzero;
  logic              s1_neg_sel;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      p_sum0     <= '0;
      p_sum1     <= '0;
      p_cout0    <= '0;
      p_cout1    <= '0;
      q_sum0     <= '0;
      q_sum1     <= '0;
      q_cout0    <= '0;
      q_cout1    <= '0;
      s1_mode    <= AR_PASS;
      s1_first   <= 1'b0;
      s1_last    <= 1'b0;
      s1_csa_out <= 1'b0;
      s1_nonzero <= 1'b0;
      s1_neg_sel <= 1'b0;
    end else if (in_valid) begin
      for (int unsigned g = 0; g < SEGS; g++) begin
        {p_cout0[g], p_sum0[g*SEG_BITS+:SEG_BITS]} <=
            (SEG_BITS + 1)'(in_a[g*SEG_BITS+:SEG_BITS]) + (SEG_BITS + 1)'(p_y[g*SEG_BITS+:SEG_BITS]);
        {p_cout1[g], p_sum1[g*SEG_BITS+:SEG_BITS]} <=
            (SEG_BITS + 1)'(in_a[g*SEG_BITS+:SEG_BITS]) + (SEG_BITS + 1)'(p_y[g*SEG_BITS+:SEG_BITS]) +
            (SEG_BITS + 1)'(1);
        {q_cout0[g], q_sum0[g*SEG_BITS+:SEG_BITS]} <=
            (SEG_BITS + 1)'(csa_sum[g*SEG_BITS+:SEG_BITS]) +
            (SEG_BITS + 1)'(csa_shift[g*SEG_BITS+:SEG_BITS]);
        {q_cout1[g], q_sum1[g*SEG_BITS+:SEG_BITS]} <=
            (SEG_BITS + 1)'(csa_sum[g*SEG_BITS+:SEG_BITS]) +
            (SEG_BITS + 1)'(csa_shift[g*SEG_BITS+:SEG_BITS]) + (SEG_BITS + 1)'(1);
      end
      s1_mode    <= in_mode;
      s1_first   <= in_first;
      s1_last    <= in_last;
      s1_csa_out <= csa_carry[SLICE_BITS-1];
      s1_nonzero <= nonzero;
      s1_neg_sel <= in_neg_sel;
    end
  end

  // STAGE 2 SEGMENT CARRIES AND THE DECISION
  logic p_carry_q;
  logic q_carry_q;
  logic p_cout;
  logic q_cout;

  // Segment carries come from a prefix tree over the segment carry-outs, so the
  // wide sum selects hang off the tree and are not in the carry path.
  logic [SEGS:0] p_seg_carry;
  logic [SEGS:0] q_seg_carry;

  msl_addsub_prefix #(
      .WIDTH(SEGS)
  ) u_p_prefix (
      .generate_in (p_cout0),
      .propagate_in(p_cout1),
      .carry_in    (s1_first ? (s1_mode == AR_SUB || s1_mode == AR_CMP) : p_carry_q),
      .carry       (p_seg_carry)
  );

  msl_addsub_prefix #(
      .WIDTH(SEGS)
  ) u_q_prefix (
      .generate_in (q_cout0),
      .propagate_in(q_cout1),
      .carry_in    (s1_first ? 1'b0 : q_carry_q),
      .carry       (q_seg_carry)
  );

  always_comb begin
    for (int unsigned g = 0; g < SEGS; g++) begin
      out_p[g*SEG_BITS+:SEG_BITS] = p_seg_carry[g] ? p_sum1[g*SEG_BITS+:SEG_BITS] :
          p_sum0[g*SEG_BITS+:SEG_BITS];
      out_q[g*SEG_BITS+:SEG_BITS] = q_seg_carry[g] ? q_sum1[g*SEG_BITS+:SEG_BITS] :
          q_sum0[g*SEG_BITS+:SEG_BITS];
    end
  end

  assign p_cout = p_seg_carry[SEGS];
  assign q_cout = q_seg_carry[SEGS];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      p_carry_q <= 1'b0;
      q_carry_q <= 1'b0;
    end else if (s1_valid) begin
      p_carry_q <= p_cout;
      q_carry_q <= q_cout;
    end
  end

  // Q overflows past the top word when either its carry-save row or its
  // adder carries out, never both, because Q is below twice the top weight.
  always_comb begin
    unique case (s1_mode)
      AR_ADD, AR_CANON: out_decision = q_cout || s1_csa_out;
      AR_SUB, AR_CMP:   out_decision = !p_cout;
      AR_NEG:           out_decision = s1_neg_sel && s1_nonzero;
      default:          out_decision = 1'b0;
    endcase
  end

  assign out_valid = s1_valid;
  assign out_last  = s1_last;

endmodule
