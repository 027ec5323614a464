// Beat issue: slot pick, B and modulus row addresses, and the lane operands of each beat
module msl_mmul_issue
  import msl_mmul_pkg::*;
#(
    parameter int unsigned WORD_BITS = 64,
    parameter int unsigned LANES = 8,
    parameter int unsigned SMALL_SLOTS = 12,
    parameter int unsigned LARGE_SLOTS = 2,
    parameter int unsigned SLOT_ID_BITS = 4,
    parameter int unsigned ACC_ROW_BITS = 7,
    parameter int unsigned BANK_BITS = 3,
    parameter int unsigned ROWS_SMALL = 3,  // accumulator rows of a small slot
    parameter int unsigned ROWS_LARGE = 11,
    parameter int unsigned CACHE_ROWS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::view_t slot_view[SMALL_SLOTS+LARGE_SLOTS],
    input logic slot_b_guard[SMALL_SLOTS+LARGE_SLOTS],
    input logic slot_a_guard[SMALL_SLOTS+LARGE_SLOTS],
    input logic [WORD_BITS-1:0] slot_m[SMALL_SLOTS+LARGE_SLOTS],
    input logic [WORD_BITS-1:0] slot_a[SMALL_SLOTS+LARGE_SLOTS],

    // last operand rows written at the pick edge
    /* verilator lint_off UNUSEDSIGNAL */
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::arrive_t arrive,
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::copy_t   copy,
    /* verilator lint_on UNUSEDSIGNAL */

    // digits and passes starting now, which make their slot a candidate
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::digit_start_t quot_start,
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::pass_t prep_pass,
    input logic prep_start,  // beat 0 of this slot goes now, B from the pipe

    // digits leaving their multipliers at the select stage
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::digit_t quot_result,
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::pass_done_t prep_result,

    // B store read, data in the next cycle
    output msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::row_read_t b_read,
    input logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] b_read_data,

    input logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] cache_rows[CACHE_ROWS],

    // resolve pipe: words of its last stage and the rows leaving it
    input logic [         WORD_BITS-1:0]                view_words   [2*msl_pkg::CTX_BANKS],
    input logic [                   1:0]                res_row_valid,
    input logic [      SLOT_ID_BITS-1:0]                res_row_slot,
    input logic [                   3:0]                res_row_index[                   2],
    input logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] res_row_data [                   2],

    // slot bookkeeping of the pick
    output msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::pick_t pick,

    // lane operands of the beat at the select stage
    output logic [WORD_BITS-1:0] issue_a,
    output logic [WORD_BITS-1:0] issue_m,
    output msl_mmul_beat#(WORD_BITS, LANES / 2, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::beat_t issue_info
);

  import msl_pkg::*;

  localparam int unsigned HALF = LANES / 2;
  localparam int unsigned HALF_SHIFT = $clog2(HALF);
  localparam int unsigned WINDOW = HALF + 2;
  localparam int unsigned SLOTS = SMALL_SLOTS + LARGE_SLOTS;

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [CTX_BANKS-1:0][WORD_BITS-1:0] row_t;
  typedef logic [SLOT_ID_BITS-1:0] slot_t;
  typedef logic [ACC_ROW_BITS-1:0] acc_row_t;
  typedef logic [BANK_BITS-1:0] bank_t;
  typedef msl_mmul_beat#(WORD_BITS, HALF, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::beat_t beat_t;

  typedef struct packed {
    logic       valid;
    logic       stream;
    slot_t      slot;
    logic [6:0] beat;
    logic [6:0] iter;
    logic       last;
    logic       last_iter;
    bank_t      bank;
    acc_row_t   row;
  } stage_t;

  localparam int unsigned LEAVES = 1 << $clog2(SLOTS);

  typedef struct packed {
    logic       valid;
    logic [6:0] iter;
    slot_t      after;  // position in the round-robin order
  } rank_t;

  typedef struct packed {
    rank_t rank;
    slot_t slot;
  } offer_t;

  function automatic logic ahead(input rank_t first, input rank_t second);
    if (!first.valid) return 1'b0;
    if (!second.valid) return 1'b1;
    if (first.iter != second.iter) return first.iter > second.iter;
    return first.after < second.after;
  endfunction

  function automatic acc_row_t acc_base(input slot_t slot);
    return acc_row_t'(slot_base(int'(slot), SMALL_SLOTS, ROWS_SMALL, ROWS_LARGE));
  endfunction

  function automatic acc_row_t acc_span(input slot_t slot);
    return acc_row_t'(slot_span(int'(slot), SMALL_SLOTS, ROWS_SMALL, ROWS_LARGE));
  endfunction

  // ===========================================================================
  // PICK
  // ===========================================================================
  // A beat is chosen two cycles before the lanes (pick), its B row address goes to the RAM in
  // the next cycle (address) and the row is selected into the lane registers after that
  // (select). A slot becomes a candidate in the cycle its quotient digit or m0 pass starts, so
  // the digit leaves its multiplier exactly when a beat picked at once reaches the select stage.
  stage_t         address_q;
  stage_t         select_q;
  stage_t         pick_stage;
  slot_t          rr_q;
  logic           candidate     [   SLOTS];
  logic           pick_found;
  offer_t         offers        [2*LEAVES];
  slot_t          pick_choice;
  slot_t          pick_new;
  logic           continue_beat;
  acc_row_t       pick_rows;

  // A row written at the pick edge is in the RAM before the address stage reads it.
  logic     [1:0] rows_in       [   SLOTS];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic last_copy;
      last_copy = copy.write && copy.last && (copy.dst == slot_t'(slot));
      rows_in[slot][0] = slot_view[slot].a_done || (last_copy && copy.to_a)
          || (arrive.a && (arrive.slot == slot_t'(slot)) && (slot_view[slot].a_rows + 4'd1 == slot_view[slot].rows));
      rows_in[slot][1] = slot_view[slot].b_done || (last_copy && copy.to_b)
          || (arrive.b && (arrive.slot == slot_t'(slot)) && (slot_view[slot].b_rows + 4'd1 == slot_view[slot].rows));
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic due;
      due = slot_view[slot].pending || (quot_start.valid && (quot_start.slot == slot_t'(slot)))
          || (prep_pass.valid && !prep_pass.modulus && (prep_pass.slot == slot_t'(slot)));
      candidate[slot] = due && ((slot_view[slot].state == SLOT_RUN) || (slot_view[slot].state == SLOT_LOAD))
          && rows_in[slot][0] && rows_in[slot][1];
    end

    // The product furthest along goes first, so slots free up sooner, and ties go round robin
    // from the slot after the last pick. A tree of pairwise compares keeps this to four levels.
    for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
      offers[LEAVES+leaf] = '0;
      if (leaf < SLOTS) begin
        offers[LEAVES+leaf].rank.valid = candidate[leaf];
        offers[LEAVES+leaf].rank.iter = slot_view[leaf].iter;
        offers[LEAVES+leaf].rank.after = (slot_t'(leaf) > rr_q) ?
            slot_t'(int'(leaf) - int'(rr_q) - 1) : slot_t'(int'(leaf) + SLOTS - int'(rr_q) - 1);
        offers[LEAVES+leaf].slot = slot_t'(leaf);
      end
    end
    offers[0] = '0;
    for (int node = LEAVES - 1; node >= 1; node--) begin
      offers[node] = ahead(offers[2*node+1].rank, offers[2*node].rank) ? offers[2*node+1] :
          offers[2*node];
    end
    pick_found = offers[1].rank.valid;
    pick_choice = offers[1].rank.valid ? offers[1].slot : '0;

    // the beats of one iteration go out back to back
    continue_beat = address_q.valid && !address_q.last;
    pick_new = pick_choice;
    pick_stage = '0;
    if (continue_beat) begin
      pick_stage.valid = 1'b1;
      pick_stage.stream = address_q.stream;
      pick_stage.slot = address_q.slot;
      pick_stage.beat = address_q.beat + 7'd1;
      pick_stage.iter = address_q.iter;
      pick_stage.last_iter = address_q.last_iter;
      pick_rows = acc_span(address_q.slot);
      pick_stage.row = address_q.row;
      if (int'(address_q.bank) + HALF >= WINDOW) begin
        pick_stage.bank = bank_t'(int'(address_q.bank) + HALF - WINDOW);
        pick_stage.row  = address_q.row + acc_row_t'(1);
        if (pick_stage.row >= pick_rows) pick_stage.row = '0;
      end else begin
        pick_stage.bank = bank_t'(int'(address_q.bank) + HALF);
      end
    end else begin
      // a start goes before the ranked candidates, since its B words leave the pipe on time
      pick_new = prep_start ? prep_pass.slot : pick_choice;
      pick_stage.valid = pick_found || prep_start;
      pick_stage.stream = prep_start;
      pick_stage.slot = pick_new;
      pick_stage.beat = '0;
      pick_stage.iter = slot_view[pick_new].iter;
      pick_stage.last_iter = (slot_view[pick_new].iter == slot_view[pick_new].cmd.words - 7'd1);
      pick_stage.bank = slot_view[pick_new].bank;
      pick_stage.row = slot_view[pick_new].row;
      pick_rows = acc_span(pick_new);
    end
    pick_stage.last = (pick_stage.beat == slot_view[pick_stage.slot].beats - 7'd1);

    // window base of the following iteration
    pick.bank = slot_view[pick_stage.slot].bank + bank_t'(1);
    pick.row = slot_view[pick_stage.slot].row;
    if (pick.bank >= bank_t'(WINDOW)) begin
      pick.bank = '0;
      pick.row  = pick.row + acc_row_t'(1);
      if (pick.row >= pick_rows) pick.row = '0;
    end
  end

  assign pick.valid     = pick_stage.valid;
  assign pick.slot      = pick_stage.slot;
  assign pick.beat      = pick_stage.beat;
  assign pick.last      = pick_stage.last;
  assign pick.last_iter = pick_stage.last_iter;

  // ===========================================================================
  // ADDRESS
  // ===========================================================================
  logic [6:0] address_offset;
  logic [5:0] address_cache_offset;
  row_t       select_n_row_q;
  logic [2:0] select_cache_offset_q;

  always_comb begin
    address_offset = address_q.beat << HALF_SHIFT;
    address_cache_offset = address_offset[5:0] + {slot_view[address_q.slot].mod, 5'd0};
    if (slot_view[address_q.slot].cmd.words > words_t'(32))
      address_cache_offset = address_offset[5:0];
  end

  assign b_read.en   = address_q.valid;
  assign b_read.slot = address_q.slot;
  assign b_read.row  = address_offset[6:3];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      address_q             <= '0;
      select_q              <= '0;
      select_n_row_q        <= '0;
      select_cache_offset_q <= '0;
      rr_q                  <= '0;
    end else begin
      address_q <= pick_stage;
      select_q  <= address_q;
      if (address_q.valid) begin
        select_n_row_q        <= cache_rows[address_cache_offset[5:3]];
        select_cache_offset_q <= address_cache_offset[2:0];
      end
      if (!continue_beat && pick_found && !prep_start) rr_q <= pick_choice;
    end
  end

  // ===========================================================================
  // SELECT
  // ===========================================================================
  logic           issue_valid;
  slot_t          issue_slot;
  logic     [6:0] issue_beat;
  word_t          issue_a_q;
  word_t          issue_m_q;
  logic           issue_bypass;
  logic           issue_first_bypass;
  beat_t          info;
  logic     [6:0] issue_offset;
  acc_row_t       issue_rows;

  // a word of a streamed consumer's B: a row that left the pipe last cycle, else the last stage
  function automatic word_t stream_word(input logic [6:0] index, input slot_t source);
    logic half;
    half = index[3];
    if (res_row_valid[half] && (res_row_slot == source) && (res_row_index[half] == index[6:3]))
      return res_row_data[half][index[2:0]];
    return view_words[index[3:0]];
  endfunction

  always_comb begin
    issue_valid = select_q.valid;
    issue_slot = select_q.slot;
    issue_beat = select_q.beat;
    issue_bypass = quot_result.valid && (quot_result.slot == issue_slot);
    issue_first_bypass = prep_result.valid && !prep_result.modulus
        && (prep_result.slot == issue_slot);
    issue_a = (issue_beat != '0) ? issue_a_q
            : issue_bypass ? quot_result.a_word
            : issue_first_bypass ? prep_result.a_word
            : slot_a[issue_slot];
    issue_m = (issue_beat != '0) ? issue_m_q
            : issue_bypass ? quot_result.digit
            : issue_first_bypass ? prep_result.product
            : slot_m[issue_slot];
    issue_rows = acc_span(issue_slot);
    issue_offset = issue_beat << HALF_SHIFT;

    info = '0;
    info.valid = issue_valid;
    info.slot = issue_slot;
    info.beat = issue_beat;
    info.first = (issue_beat == '0);
    info.last = select_q.last;
    info.last_iter = select_q.last_iter;
    info.quot_trigger = !select_q.last_iter
        && (issue_beat == (((HALF == 1) && (slot_view[issue_slot].beats > 7'd1)) ? 7'd1 : 7'd0));
    info.quot_word = ((HALF == 1) && (slot_view[issue_slot].beats > 7'd1)) ? 1'b0 : 1'b1;
    info.iter = select_q.iter;
    info.words = slot_view[issue_slot].cmd.words;
    info.bank = select_q.bank;
    info.row = acc_base(issue_slot) + select_q.row;
    info.row_next = acc_base(issue_slot) +
        ((select_q.row + acc_row_t'(1) >= issue_rows) ? '0 : select_q.row + acc_row_t'(1));
    info.guard_word = (BANK_BITS + 1)'(slot_view[issue_slot].cmd.words - issue_offset + 7'd1);
    info.a_word = issue_a;
    // b_s is only read by the last beat, where it sits in the row leaving the pipe with word s
    info.b_guard = slot_b_guard[issue_slot];
    if (select_q.stream)
      info.b_guard = select_q.last && stream_word(
        slot_view[issue_slot].cmd.words, slot_view[issue_slot].b_src
      ) [0];
    info.stream = select_q.stream;
    info.stream_a = select_q.stream && (issue_beat == '0) && slot_view[issue_slot].a_fwd
        && (slot_view[issue_slot].a_src == slot_view[issue_slot].b_src);
    info.a_guard = slot_a_guard[issue_slot];
    info.mod_entry = slot_view[issue_slot].mod;
    for (int unsigned lane = 0; lane < HALF; lane++) begin
      logic in_value;
      in_value = (issue_offset + 7'(lane)) < slot_view[issue_slot].cmd.words;
      if (!in_value) info.b_words[lane] = '0;
      else if (select_q.stream)
        info.b_words[lane] = stream_word(issue_offset + 7'(lane), slot_view[issue_slot].b_src);
      else info.b_words[lane] = b_read_data[issue_offset[2:0]+3'(lane)];
      info.n_words[lane] = in_value ? select_n_row_q[select_cache_offset_q+3'(lane)] : '0;
    end
  end

  assign issue_info = info;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      issue_a_q <= '0;
      issue_m_q <= '0;
    end else if (issue_valid) begin
      issue_a_q <= issue_a;
      issue_m_q <= issue_m;
    end
  end

endmodule
