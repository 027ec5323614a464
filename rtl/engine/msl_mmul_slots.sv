// Product slots: allocation, operand loads and copies, digit and iteration bookkeeping
module msl_mmul_slots
  import msl_mmul_pkg::*;
#(
    parameter int unsigned WORD_BITS    = 64,
    parameter int unsigned LANES        = 8,
    parameter int unsigned SMALL_SLOTS  = 12,
    parameter int unsigned LARGE_SLOTS  = 2,
    parameter int unsigned SMALL_WORDS  = 16,
    parameter int unsigned SLOT_ID_BITS = 4,
    parameter int unsigned ACC_ROW_BITS = 7,
    parameter int unsigned BANK_BITS    = 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // command accept
    input  msl_pkg::mul_cmd_t                    in_cmd,
    input  logic                                 accept_product,
    output logic                                 alloc_valid,
    output logic              [SLOT_ID_BITS-1:0] alloc_slot,
    output logic                                 all_free,

    // operand and modulus loads
    input  logic                                                       accept_ldmod,
    input  msl_pkg::words_t                                            ldmod_words,
    output logic                                                       rd_req,
    output msl_pkg::ctx_addr_t                                         rd_addr,
    output logic               [msl_pkg::CTX_BANKS-1:0]                rd_mask,
    input  logic                                                       rd_gnt,
    input  logic               [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] rd_data,
    output logic                                                       rel_valid,
    output msl_pkg::tag_t                                              rel_tag,
    output logic                                                       loader_busy,

    // loaded rows, words past the value stored as zero
    output msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::arrive_t arrive,
    output logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] arrive_data,

    // producer row read from the result store or taken from the resolve pipe
    output msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::copy_read_t copy_read,
    input logic copy_read_ok,
    input logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] copy_data,

    // operand rows copied from a producer
    output msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::copy_t copy,

    // preparation passes, quotient digits and beat picks
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::pass_t prep_pass,
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::pass_done_t prep_result,
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::digit_start_t quot_start,
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::digit_t quot_result,
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::pick_t pick,

    // result and drain
    input  logic [             1:0] res_row_valid,
    input  logic [SLOT_ID_BITS-1:0] res_row_slot,
    input  logic [             3:0] res_row_index  [2],
    input  logic                    res_done,
    input  logic [SLOT_ID_BITS-1:0] res_done_slot,
    output logic                    drain_pick,
    input  logic                    drain_ready,
    output logic [SLOT_ID_BITS-1:0] drain_pick_slot,
    input  logic                    drain_done,
    input  logic [SLOT_ID_BITS-1:0] drain_done_slot,

    output msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::view_t slot_view[SMALL_SLOTS+LARGE_SLOTS],

    // operand and digit words
    output logic [WORD_BITS-1:0] slot_b0     [SMALL_SLOTS+LARGE_SLOTS],
    output logic                 slot_b_guard[SMALL_SLOTS+LARGE_SLOTS],
    output logic                 slot_a_guard[SMALL_SLOTS+LARGE_SLOTS],
    output logic [WORD_BITS-1:0] slot_c      [SMALL_SLOTS+LARGE_SLOTS],
    output logic [WORD_BITS-1:0] slot_m      [SMALL_SLOTS+LARGE_SLOTS],
    output logic [WORD_BITS-1:0] slot_a      [SMALL_SLOTS+LARGE_SLOTS]
);

  import msl_pkg::*;
  import msl_mmul_pkg::*;

  localparam int unsigned HALF = LANES / 2;
  localparam int unsigned HALF_SHIFT = $clog2(HALF);
  localparam int unsigned SLOTS = SMALL_SLOTS + LARGE_SLOTS;

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [SLOT_ID_BITS-1:0] slot_t;

  slot_state_e                    slot_state        [SLOTS];
  prep_state_e                    slot_prep         [SLOTS];
  mul_cmd_t                       slot_cmd          [SLOTS];
  logic        [             6:0] slot_beats        [SLOTS];
  logic        [             3:0] slot_rows         [SLOTS];
  logic        [             6:0] slot_iter         [SLOTS];
  logic                           slot_mod          [SLOTS];
  logic                           slot_a_fwd        [SLOTS];
  logic                           slot_b_fwd        [SLOTS];
  slot_t                          slot_a_src        [SLOTS];
  slot_t                          slot_b_src        [SLOTS];
  logic                           slot_a_done       [SLOTS];
  logic                           slot_b_done       [SLOTS];
  logic        [             3:0] slot_a_rows       [SLOTS];
  logic        [             3:0] slot_b_rows       [SLOTS];
  logic                           slot_a0_ok        [SLOTS];
  logic                           slot_b0_ok        [SLOTS];
  logic                           slot_pending      [SLOTS];
  logic        [   BANK_BITS-1:0] slot_bank         [SLOTS];
  logic        [ACC_ROW_BITS-1:0] slot_row          [SLOTS];
  logic                           slot_drain        [SLOTS];
  logic        [             3:0] slot_result       [SLOTS];
  logic        [             3:0] slot_copies       [SLOTS];
  logic                           match_a;
  logic                           match_b;
  slot_t                          match_a_slot;
  slot_t                          match_b_slot;
  logic                           next_a;
  logic                           next_b;
  logic                           arrive_a;
  logic                           arrive_b;
  logic                           arrive_n;
  logic                           arrive_np;
  slot_t                          arrive_slot;
  logic        [             3:0] arrive_row;
  logic                           arrive_guard_row;
  word_t                          arrive_guard_word;
  slot_t                          copy_src;
  logic                           copy_guard_row;
  logic                           copy_guard_bit;

  // ===========================================================================
  // ALLOCATION AND SOURCE MATCH
  // ===========================================================================
  logic                           fits_small;
  logic                           small_found;
  logic                           large_found;
  slot_t                          small_free;
  slot_t                          large_free;

  always_comb begin
    fits_small  = (in_cmd.words <= words_t'(SMALL_WORDS));
    small_found = 1'b0;
    large_found = 1'b0;
    small_free  = '0;
    large_free  = '0;
    all_free    = 1'b1;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (slot_state[slot] == SLOT_FREE) begin
        if (slot < SMALL_SLOTS) begin
          small_found = 1'b1;
          small_free  = slot_t'(slot);
        end else begin
          large_found = 1'b1;
          large_free  = slot_t'(slot);
        end
      end else begin
        all_free = 1'b0;
      end
    end
    alloc_valid = fits_small ? (small_found || large_found) : large_found;
    alloc_slot = (fits_small && small_found) ? small_free : large_free;

    // an operand still owed by one of our own MUL_AB products is taken from its result rows
    match_a = 1'b0;
    match_b = 1'b0;
    match_a_slot = '0;
    match_b_slot = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if ((slot_state[slot] != SLOT_FREE) && (slot_state[slot] != SLOT_HOLD)
          && (slot_cmd[slot].op == MUL_AB)) begin
        if (slot_cmd[slot].dst == in_cmd.src_a) begin
          match_a = 1'b1;
          match_a_slot = slot_t'(slot);
        end
        if (slot_cmd[slot].dst == in_cmd.src_b) begin
          match_b = 1'b1;
          match_b_slot = slot_t'(slot);
        end
      end
    end
  end

  // ===========================================================================
  // SLOT STATE
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        slot_state[slot]   <= SLOT_FREE;
        slot_prep[slot]    <= PREP_C_REQ;
        slot_cmd[slot]     <= '0;
        slot_beats[slot]   <= '0;
        slot_rows[slot]    <= '0;
        slot_iter[slot]    <= '0;
        slot_mod[slot]     <= 1'b0;
        slot_a_fwd[slot]   <= 1'b0;
        slot_b_fwd[slot]   <= 1'b0;
        slot_a_src[slot]   <= '0;
        slot_b_src[slot]   <= '0;
        slot_a_done[slot]  <= 1'b0;
        slot_b_done[slot]  <= 1'b0;
        slot_a_rows[slot]  <= '0;
        slot_a0_ok[slot]   <= 1'b0;
        slot_b0_ok[slot]   <= 1'b0;
        slot_b_rows[slot]  <= '0;
        slot_b0[slot]      <= '0;
        slot_b_guard[slot] <= 1'b0;
        slot_a_guard[slot] <= 1'b0;
        slot_c[slot]       <= '0;
        slot_m[slot]       <= '0;
        slot_a[slot]       <= '0;
        slot_pending[slot] <= 1'b0;
        slot_bank[slot]    <= '0;
        slot_row[slot]     <= '0;
        slot_drain[slot]   <= 1'b0;
        slot_result[slot]  <= '0;
        slot_copies[slot]  <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        logic [3:0] copies;
        copies = slot_copies[slot];

        // allocation
        if (accept_product && (alloc_slot == slot_t'(slot))) begin
          slot_state[slot]  <= SLOT_LOAD;
          slot_prep[slot]   <= PREP_C_REQ;
          slot_cmd[slot]    <= in_cmd;
          slot_beats[slot]  <= (in_cmd.words + 7'(HALF - 1)) >> HALF_SHIFT;
          slot_rows[slot]   <= 4'((in_cmd.words + 7'd8) >> 3);
          slot_iter[slot]   <= '0;
          slot_mod[slot]    <= (in_cmd.words > words_t'(32)) ? 1'b0 : in_cmd.mod_sel;
          slot_a_fwd[slot]  <= match_a;
          slot_b_fwd[slot]  <= match_b;
          slot_a_src[slot]  <= match_a_slot;
          slot_b_src[slot]  <= match_b_slot;
          slot_a_done[slot] <= 1'b0;
          slot_b_done[slot] <= 1'b0;
          slot_a_rows[slot] <= '0;
          slot_a0_ok[slot] <= 1'b0;
          slot_b0_ok[slot] <= 1'b0;
          slot_b_rows[slot] <= '0;
          slot_pending[slot] <= 1'b0;
          slot_bank[slot]   <= '0;
          slot_row[slot]    <= '0;
          slot_drain[slot]  <= 1'b0;
          slot_result[slot] <= '0;
        end

        // forwarding references
        if (accept_product && match_a && (match_a_slot == slot_t'(slot))) copies = copies + 4'd1;
        if (accept_product && match_b && (match_b_slot == slot_t'(slot))) copies = copies + 4'd1;
        if (copy.write && copy.last && (copy_src == slot_t'(slot))) begin
          copies = copies - 4'(copy.to_a) - 4'(copy.to_b);
        end
        slot_copies[slot] <= copies;

        // operand rows from the RAM
        if (arrive_a && (arrive_slot == slot_t'(slot))) begin
          slot_a_rows[slot] <= slot_a_rows[slot] + 4'd1;
          if (slot_a_rows[slot] + 4'd1 == slot_rows[slot]) slot_a_done[slot] <= 1'b1;
          if (arrive_row == '0) slot_a0_ok[slot] <= 1'b1;
          if (arrive_guard_row) slot_a_guard[slot] <= arrive_guard_word[0];
        end
        if (arrive_b && (arrive_slot == slot_t'(slot))) begin
          slot_b_rows[slot] <= slot_b_rows[slot] + 4'd1;
          if (slot_b_rows[slot] + 4'd1 == slot_rows[slot]) slot_b_done[slot] <= 1'b1;
          if (arrive_row == '0) begin
            slot_b0[slot]    <= arrive_data[0];
            slot_b0_ok[slot] <= 1'b1;
          end
          if (arrive_guard_row) slot_b_guard[slot] <= arrive_guard_word[0];
        end

        // operand rows from a producer
        if (copy.write && copy.to_b && (copy.dst == slot_t'(slot))) begin
          if (copy.row == '0) begin
            slot_b0[slot]    <= copy_data[0];
            slot_b0_ok[slot] <= 1'b1;
          end
          if (copy_guard_row) slot_b_guard[slot] <= copy_guard_bit;
          if (copy.last) slot_b_done[slot] <= 1'b1;
        end
        if (copy.write && copy.to_a && (copy.dst == slot_t'(slot))) begin
          if (copy.row == '0) slot_a0_ok[slot] <= 1'b1;
          if (copy_guard_row) slot_a_guard[slot] <= copy_guard_bit;
          if (copy.last) slot_a_done[slot] <= 1'b1;
        end

        // result rows written so far, which a consumer may copy
        if ((res_row_valid != '0) && (res_row_slot == slot_t'(slot))) begin
          slot_result[slot] <= slot_result[slot] + 4'(res_row_valid[0]) + 4'(res_row_valid[1]);
        end

        if ((slot_state[slot] == SLOT_LOAD) && slot_a_done[slot] && slot_b_done[slot]
            && (slot_prep[slot] == PREP_DONE)) begin
          slot_state[slot] <= SLOT_RUN;
        end

        // preparation passes, where the m_0 pass of a start is picked as its c pass leaves
        if (prep_result.valid && (prep_result.slot == slot_t'(slot))) begin
          if (prep_result.modulus) begin
            slot_c[slot]    <= prep_result.product;
            slot_prep[slot] <= PREP_M_REQ;
          end else begin
            slot_m[slot]    <= prep_result.product;
            slot_a[slot]    <= prep_result.a_word;
            slot_prep[slot] <= PREP_DONE;
          end
        end
        if (prep_pass.valid && (prep_pass.slot == slot_t'(slot))) begin
          slot_prep[slot] <= prep_pass.modulus ? PREP_C_WAIT : PREP_M_WAIT;
        end

        // quotient digits of the following iterations
        if (quot_result.valid && (quot_result.slot == slot_t'(slot))) begin
          slot_m[slot] <= quot_result.digit;
          slot_a[slot] <= quot_result.a_word;
        end
        if ((quot_start.valid && (quot_start.slot == slot_t'(slot)))
            || (prep_pass.valid && !prep_pass.modulus && (prep_pass.slot == slot_t'(slot)))) begin
          slot_pending[slot] <= 1'b1;
        end

        // iteration issue
        if (pick.valid && (pick.slot == slot_t'(slot))) begin
          if (pick.beat == '0) slot_pending[slot] <= 1'b0;
          if (slot_state[slot] == SLOT_LOAD) slot_state[slot] <= SLOT_RUN;
          if (pick.last) begin
            slot_iter[slot] <= slot_iter[slot] + 7'd1;
            slot_bank[slot] <= pick.bank;
            slot_row[slot]  <= pick.row;
            if (pick.last_iter) slot_state[slot] <= SLOT_FINISH;
          end
        end

        // result and drain
        if (res_done && (res_done_slot == slot_t'(slot))) slot_state[slot] <= SLOT_DONE;
        if (drain_pick && drain_ready && (drain_pick_slot == slot_t'(slot))) begin
          slot_drain[slot] <= 1'b1;
        end
        if (drain_done && (drain_done_slot == slot_t'(slot))) begin
          slot_state[slot] <= (copies == '0) ? SLOT_FREE : SLOT_HOLD;
        end
        if ((slot_state[slot] == SLOT_HOLD) && (copies == '0)) slot_state[slot] <= SLOT_FREE;
      end
    end
  end

  // ===========================================================================
  // LOADS
  // ===========================================================================
  logic         arrive_write;
  logic   [1:0] arrive_target;
  logic         next_write;
  logic   [1:0] next_target;
  words_t       arrive_words;

  msl_mmul_load #(
      .SLOT_ID_BITS(SLOT_ID_BITS),
      .DEPTH       (SLOTS + 1)
  ) u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .push_valid   (accept_product || accept_ldmod),
      .push_modulus (accept_ldmod),
      .push_slot    (alloc_slot),
      .push_src_a   (in_cmd.src_a),
      .push_src_b   (in_cmd.src_b),
      .push_words   (in_cmd.words),
      .push_need_a  (accept_ldmod || !match_a),
      .push_need_b  (accept_ldmod || !match_b),
      .push_tag     (in_cmd.tag),
      .rd_req       (rd_req),
      .rd_addr      (rd_addr),
      .rd_mask      (rd_mask),
      .rd_gnt       (rd_gnt),
      .arrive_write (arrive_write),
      .arrive_target(arrive_target),
      .arrive_slot  (arrive_slot),
      .arrive_row   (arrive_row),
      .next_write   (next_write),
      .next_target  (next_target),
      .rel_valid    (rel_valid),
      .rel_tag      (rel_tag),
      .busy         (loader_busy)
  );

  always_comb begin
    logic [6:0] limit;
    arrive_words = (arrive_target == TARGET_N) ? ldmod_words : slot_cmd[arrive_slot].words;
    limit = (arrive_target == TARGET_N) ? arrive_words : arrive_words + 7'd1;
    for (int unsigned lane = 0; lane < CTX_BANKS; lane++) begin
      arrive_data[lane] = ({arrive_row, 3'(lane)} < limit) ? rd_data[lane] : '0;
    end
    arrive_a = arrive_write && (arrive_target == TARGET_A);
    arrive_b = arrive_write && (arrive_target == TARGET_B);
    arrive_n = arrive_write && (arrive_target == TARGET_N);
    arrive_np = arrive_write && (arrive_target == TARGET_NP);
    next_a = next_write && (next_target == TARGET_A);
    next_b = next_write && (next_target == TARGET_B);
    arrive_guard_row = (arrive_row == arrive_words[6:3]);
    arrive_guard_word = arrive_data[arrive_words[2:0]];
  end

  assign arrive = '{
          a: arrive_a,
          b: arrive_b,
          n: arrive_n,
          np: arrive_np,
          slot: arrive_slot,
          row: arrive_row,
          guard_row: arrive_guard_row,
          guard_word: arrive_guard_word
      };

  // ===========================================================================
  // FORWARDED OPERAND COPIES
  // ===========================================================================
  msl_mmul_copy #(
      .WORD_BITS   (WORD_BITS),
      .SLOTS       (SLOTS),
      .SLOT_ID_BITS(SLOT_ID_BITS)
  ) u_copy (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .slot_state   (slot_state),
      .slot_cmd     (slot_cmd),
      .slot_rows    (slot_rows),
      .slot_a_fwd   (slot_a_fwd),
      .slot_b_fwd   (slot_b_fwd),
      .slot_a_src   (slot_a_src),
      .slot_b_src   (slot_b_src),
      .slot_a_done  (slot_a_done),
      .slot_b_done  (slot_b_done),
      .slot_result  (slot_result),
      .next_a       (next_a),
      .next_b       (next_b),
      .res_row_valid(res_row_valid),
      .res_row_slot (res_row_slot),
      .res_row_index(res_row_index),
      .read_en      (copy_read.en),
      .stream       (copy_read.stream),
      .read_src     (copy_read.src),
      .read_row     (copy_read.row),
      .read_ok      (copy_read_ok),
      .read_data    (copy_data),
      .dst          (copy.dst),
      .src          (copy_src),
      .to_a         (copy.to_a),
      .to_b         (copy.to_b),
      .row          (copy.row),
      .last         (copy.last),
      .guard_row    (copy_guard_row),
      .guard_bit    (copy_guard_bit),
      .write        (copy.write)
  );

  // ===========================================================================
  // DRAIN PICK
  // ===========================================================================
  always_comb begin
    drain_pick = 1'b0;
    drain_pick_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if ((slot_state[slot] == SLOT_DONE) && !slot_drain[slot]) begin
        drain_pick = 1'b1;
        drain_pick_slot = slot_t'(slot);
      end
    end

    // A product is taken in the cycle its last row is resolved when none waits, so the drain's
    // read of its first row costs no cycle.
    if (!drain_pick && res_done) begin
      drain_pick = 1'b1;
      drain_pick_slot = res_done_slot;
    end
  end

  // ===========================================================================
  // SLOT VIEW
  // ===========================================================================
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_view[slot].state   = slot_state[slot];
      slot_view[slot].prep    = slot_prep[slot];
      slot_view[slot].cmd     = slot_cmd[slot];
      slot_view[slot].beats   = slot_beats[slot];
      slot_view[slot].rows    = slot_rows[slot];
      slot_view[slot].iter    = slot_iter[slot];
      slot_view[slot].mod     = slot_mod[slot];
      slot_view[slot].a_fwd   = slot_a_fwd[slot];
      slot_view[slot].b_fwd   = slot_b_fwd[slot];
      slot_view[slot].a_src   = slot_a_src[slot];
      slot_view[slot].b_src   = slot_b_src[slot];
      slot_view[slot].a_done  = slot_a_done[slot];
      slot_view[slot].b_done  = slot_b_done[slot];
      slot_view[slot].a_rows  = slot_a_rows[slot];
      slot_view[slot].b_rows  = slot_b_rows[slot];
      slot_view[slot].a0_ok   = slot_a0_ok[slot];
      slot_view[slot].b0_ok   = slot_b0_ok[slot];
      slot_view[slot].pending = slot_pending[slot];
      slot_view[slot].bank    = slot_bank[slot];
      slot_view[slot].row     = slot_row[slot];
      slot_view[slot].drain   = slot_drain[slot];
      slot_view[slot].result  = slot_result[slot];
    end
  end

endmodule
