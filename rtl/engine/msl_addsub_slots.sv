// Result slots of the add/subtract unit, drained in order once their pass has chosen a candidate
module msl_addsub_slots
  import msl_pkg::*;
#(
    parameter int unsigned WORD_BITS = 64,
    parameter int unsigned RESULT_SLOTS = 10
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic clear,

    input  logic reserve,  // a slice that will need a slot was issued
    output logic free,
    output logic empty,

    input logic                                in_valid,
    input logic                                in_last,      // last slice of its pass
    input logic                                in_decision,  // with in_last: take in_q
    input logic      [CTX_BANKS*WORD_BITS-1:0] in_p,
    input logic      [CTX_BANKS*WORD_BITS-1:0] in_q,
    input ctx_addr_t                           in_addr,
    input logic      [          CTX_BANKS-1:0] in_mask,
    input logic                                in_wb,        // last write of its command
    input tag_t                                in_tag,

    output logic                                wr_req,
    output ctx_addr_t                           wr_addr,
    output logic      [          CTX_BANKS-1:0] wr_mask,
    output logic      [CTX_BANKS*WORD_BITS-1:0] wr_data,
    input  logic                                wr_gnt,

    output logic wb_valid,
    output tag_t wb_tag,

    // Result bypass for a read of another command
    input  ctx_addr_t                           look_addr,
    input  tag_t                                look_tag,
    output logic      [          CTX_BANKS-1:0] look_mask,
    output logic      [CTX_BANKS*WORD_BITS-1:0] look_data,
    input  ctx_addr_t                           query_addr,
    input  tag_t                                query_tag,
    input  logic                                decide_next,  // a last slice launches
    output logic                                query_wait    // the row is undecided next cycle
);

  localparam int unsigned SLICE_BITS = CTX_BANKS * WORD_BITS;
  localparam int unsigned PTR_BITS = $clog2(RESULT_SLOTS);
  localparam int unsigned COUNT_BITS = $clog2(RESULT_SLOTS + 1);

  typedef logic [SLICE_BITS-1:0] slice_t;
  typedef logic [CTX_BANKS-1:0] lanes_t;
  typedef logic [PTR_BITS-1:0] slot_t;

  function automatic slot_t next_slot(input slot_t ptr);
    return (ptr == slot_t'(RESULT_SLOTS - 1)) ? '0 : ptr + slot_t'(1);
  endfunction

  // SLOT STORAGE
  // The arrays are packed so that synthesis keeps them in flops
  slice_t    [RESULT_SLOTS-1:0] slot_p;
  slice_t    [RESULT_SLOTS-1:0] slot_q;
  ctx_addr_t [RESULT_SLOTS-1:0] slot_addr;
  lanes_t    [RESULT_SLOTS-1:0] slot_mask;
  logic      [RESULT_SLOTS-1:0] slot_full;
  logic      [RESULT_SLOTS-1:0] slot_wb;
  tag_t      [RESULT_SLOTS-1:0] slot_tag;
  slot_t                        fill_ptr;
  slot_t                        drain_ptr;
  logic      [  COUNT_BITS-1:0] slots_used;
  logic                         drain;

  assign free  = (slots_used != COUNT_BITS'(RESULT_SLOTS));
  assign empty = (slots_used == '0);

  // DECISIONS
  // Passes finish in order, so every full slot still waiting for its choice
  // belongs to the pass whose last slice decides in this cycle.
  logic [RESULT_SLOTS-1:0] slot_decided;
  logic [RESULT_SLOTS-1:0] slot_take;
  logic [RESULT_SLOTS-1:0] slot_recent;  // drained in the cycle before
  logic                    decide;

  assign decide = in_valid && in_last;

  // DRAIN
  assign wr_req = slot_full[drain_ptr] && slot_decided[drain_ptr] && !flush;
  assign wr_addr = slot_addr[drain_ptr];
  assign wr_mask = slot_mask[drain_ptr];
  assign wr_data = slot_take[drain_ptr] ? slot_q[drain_ptr] : slot_p[drain_ptr];
  assign drain = wr_req && wr_gnt;

  assign wb_valid = drain && slot_wb[drain_ptr];
  assign wb_tag = slot_tag[drain_ptr];

  // BYPASS
  // A slot drained in the cycle before still answers, because a RAM read in
  // its write cycle returns the old word. A pass that decides in the cycle of
  // the look answers from the arithmetic's output, so a read may go out a
  // cycle before the decision.
  logic [RESULT_SLOTS-1:0] look_hit;
  logic                    look_in_flight;

  always_comb begin
    look_mask  = '0;
    look_data  = '0;
    query_wait = 1'b0;
    for (int unsigned i = 0; i < RESULT_SLOTS; i++) begin
      look_hit[i] = ((slot_full[i] && (slot_decided[i] || decide)) || slot_recent[i]) &&
          slot_addr[i] == look_addr && slot_tag[i] != look_tag;
      if (look_hit[i]) begin
        look_mask = look_mask | slot_mask[i];
        if (slot_full[i] && !slot_decided[i])
          look_data = look_data | (in_decision ? slot_q[i] : slot_p[i]);
        else look_data = look_data | (slot_take[i] ? slot_q[i] : slot_p[i]);
      end
      if (slot_full[i] && !slot_decided[i] && !decide && !decide_next &&
          slot_addr[i] == query_addr && slot_tag[i] != query_tag)
        query_wait = 1'b1;
    end
    look_in_flight = decide && in_addr == look_addr && in_tag != look_tag;
    if (look_in_flight) begin
      look_mask = look_mask | in_mask;
      look_data = look_data | (in_decision ? in_q : in_p);
    end
    if (in_valid && !in_last && !decide_next && in_addr == query_addr && in_tag != query_tag)
      query_wait = 1'b1;
  end

  // POINTERS AND RESERVATIONS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_full    <= '0;
      slot_decided <= '0;
      slot_recent  <= '0;
      fill_ptr     <= '0;
      drain_ptr    <= '0;
      slots_used   <= '0;
    end else begin
      if (in_valid) fill_ptr <= next_slot(fill_ptr);
      if (drain) drain_ptr <= next_slot(drain_ptr);
      for (int unsigned i = 0; i < RESULT_SLOTS; i++) begin
        if (in_valid && fill_ptr == slot_t'(i)) slot_full[i] <= 1'b1;
        else if (drain && drain_ptr == slot_t'(i)) slot_full[i] <= 1'b0;
        if (decide && (fill_ptr == slot_t'(i) || (slot_full[i] && !slot_decided[i])))
          slot_decided[i] <= 1'b1;
        else if (in_valid && fill_ptr == slot_t'(i)) slot_decided[i] <= 1'b0;
        slot_recent[i] <= drain && drain_ptr == slot_t'(i);
      end
      unique case ({
        reserve, drain
      })
        2'b10:   slots_used <= slots_used + COUNT_BITS'(1);
        2'b01:   slots_used <= slots_used - COUNT_BITS'(1);
        default: slots_used <= slots_used;
      endcase
    end
  end

  // FILL
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned i = 0; i < RESULT_SLOTS; i++) begin
        slot_p[i]    <= '0;
        slot_q[i]    <= '0;
        slot_addr[i] <= '0;
        slot_mask[i] <= '0;
        slot_tag[i]  <= '0;
        slot_wb[i]   <= 1'b0;
        slot_take[i] <= 1'b0;
      end
    end else if (in_valid) begin
      for (int unsigned i = 0; i < RESULT_SLOTS; i++) begin
        if (decide && (fill_ptr == slot_t'(i) || (slot_full[i] && !slot_decided[i])))
          slot_take[i] <= in_decision;
        if (fill_ptr == slot_t'(i)) begin
          slot_p[i]    <= in_p;
          slot_q[i]    <= in_q;
          slot_addr[i] <= in_addr;
          slot_mask[i] <= in_mask;
          slot_tag[i]  <= in_tag;
          slot_wb[i]   <= in_wb;
        end
      end
    end
  end

endmodule
