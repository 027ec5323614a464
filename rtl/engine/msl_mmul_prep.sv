// Preparation passes of a product: c = b_0 * n', then m_0 = a_0 * c
module msl_mmul_prep
  import msl_mmul_pkg::*;
#(
    parameter int unsigned WORD_BITS    = 64,
    parameter int unsigned SLOTS        = 14,
    parameter int unsigned SLOT_ID_BITS = 4,
    parameter int unsigned BANK_BITS    = 3,
    parameter int unsigned ACC_ROW_BITS = 7
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::view_t slot_view[SLOTS],
    input logic [WORD_BITS-1:0] slot_b0[SLOTS],
    input logic [WORD_BITS-1:0] slot_c[SLOTS],
    input logic [WORD_BITS-1:0] n_prime[2],
    input logic [WORD_BITS-1:0] a_low[SLOTS],  // a_0 of every slot

    // word 0 of a producer's result, in the cycle of its last iteration's quotient stage 1
    input logic                    head_valid,
    input logic [SLOT_ID_BITS-1:0] head_slot,
    input logic [   WORD_BITS-1:0] head_word,

    output msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::pass_t pass,
    output logic pass_start,  // m_0 pass of a start, its beat 0 goes now
    output msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::pass_done_t result  // two cycles after the pass is picked
);

  import msl_mmul_pkg::*;

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [SLOT_ID_BITS-1:0] slot_t;

  typedef struct packed {
    logic  valid;
    slot_t slot;
    logic  modulus_pass;  // c = b_0 * n' rather than m_0
    logic  start;
    logic  a_streamed;    // a_0 is the producer's word 0 as well
    word_t a_word;
  } tag_t;

  tag_t  tag_q       [    2];
  word_t op_x;
  word_t op_y;

  // A forwarded operand's low word is read from its producer's result as soon as the first
  // result row is written, so the preparation passes overlap the producer's resolve.
  logic  a0_forwarded[SLOTS];
  logic  b0_forwarded[SLOTS];

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      a0_forwarded[slot] = slot_view[slot].a_fwd && (slot_view[slot_view[slot].a_src].result != '0);
      b0_forwarded[slot] = slot_view[slot].b_fwd && (slot_view[slot_view[slot].b_src].result != '0);
    end
  end

  // START PASSES
  // A consumer whose B comes from a producer entering its last resolve gets its c pass from the
  // early word 0 and its m_0 pass straight after, ahead of every other pass.
  logic  start_found;
  slot_t start_slot;
  logic  start_a_streamed;
  logic  chain_m;
  logic  pick_a_streamed;

  always_comb begin
    start_found = 1'b0;
    start_slot = '0;
    start_a_streamed = 1'b0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      logic a_same;
      a_same = slot_view[slot].a_fwd && (slot_view[slot].a_src == head_slot);
      if (head_valid && (slot_view[slot].state == SLOT_LOAD) && (slot_view[slot].prep == PREP_C_REQ)
          && slot_view[slot].b_fwd && (slot_view[slot].b_src == head_slot)
          && (a_same || (!slot_view[slot].a_fwd && slot_view[slot].a0_ok))) begin
        start_found = 1'b1;
        start_slot = slot_t'(slot);
        start_a_streamed = a_same;
      end
    end
    chain_m = tag_q[1].valid && tag_q[1].start && tag_q[1].modulus_pass;
  end

  always_comb begin
    pass.valid = 1'b0;
    pass.slot = '0;
    pass.modulus = 1'b0;
    pass_start = 1'b0;
    pick_a_streamed = 1'b0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if ((slot_view[slot].state == SLOT_LOAD)
          && (((slot_view[slot].prep == PREP_C_REQ) && (slot_view[slot].b0_ok || b0_forwarded[slot]))
           || ((slot_view[slot].prep == PREP_M_REQ) && (slot_view[slot].a0_ok || a0_forwarded[slot])))) begin
        pass.valid = 1'b1;
        pass.slot = slot_t'(slot);
        pass.modulus = (slot_view[slot].prep == PREP_C_REQ);
      end
    end
    // own rows once the copy has reached them, because a finished copy lets the producer's slot go
    op_x = pass.modulus ?
        (slot_view[pass.slot].b0_ok ? slot_b0[pass.slot] : a_low[slot_view[pass.slot].b_src]) :
        (slot_view[pass.slot].a0_ok ? a_low[pass.slot] : a_low[slot_view[pass.slot].a_src]);
    op_y = pass.modulus ? n_prime[slot_view[pass.slot].mod] : slot_c[pass.slot];

    if (chain_m) begin
      pass.valid = 1'b1;
      pass.slot = tag_q[1].slot;
      pass.modulus = 1'b0;
      pass_start = 1'b1;
      pick_a_streamed = tag_q[1].a_streamed;
      op_x = tag_q[1].a_streamed ? tag_q[1].a_word : a_low[tag_q[1].slot];
      op_y = result.product;
    end else if (start_found) begin
      pass.valid = 1'b1;
      pass.slot = start_slot;
      pass.modulus = 1'b1;
      pick_a_streamed = start_a_streamed;
      op_x = head_word;
      op_y = n_prime[slot_view[start_slot].mod];
    end
  end

  msl_mmul_low #(
      .WORD_BITS(WORD_BITS)
  ) u_low (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .op_x   (op_x),
      .op_y   (op_y),
      .product(result.product)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tag_q[0] <= '0;
      tag_q[1] <= '0;
    end else begin
      tag_q[0] <= '{
          valid: pass.valid,
          slot: pass.slot,
          modulus_pass: pass.modulus,
          start: pass_start || (pass.modulus && start_found && !chain_m),
          a_streamed: pick_a_streamed,
          a_word: op_x
      };
      tag_q[1] <= tag_q[0];
    end
  end

  assign result.valid   = tag_q[1].valid;
  assign result.slot    = tag_q[1].slot;
  assign result.modulus = tag_q[1].modulus_pass;
  assign result.a_word  = tag_q[1].a_word;

endmodule
