// Montgomery multiplier: word-serial CIOS over carry-save lanes with a radix-4 guard step
module msl_mmul #(
    parameter int unsigned WORD_BITS   = 64,
    parameter int unsigned LANES       = 8,
    parameter int unsigned SMALL_SLOTS = 12,  // slots of up to SMALL_WORDS words
    parameter int unsigned LARGE_SLOTS = 2,   // slots of up to MAX_WORDS words
    parameter int unsigned SMALL_WORDS = 16,
    parameter int unsigned MAX_WORDS   = 64
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  abort,
           msl_unit_if.unit       cmd,
           msl_ram_port_if.client ram,
           msl_fwd_if.mul         fwd,
           msl_modc_if.mul        modc,
    output logic                  idle
);

  import msl_pkg::*;

  // ===========================================================================
  // DIMENSIONS
  // ===========================================================================
  localparam int unsigned HALF = LANES / 2;  // words of B (and of N) per beat
  localparam int unsigned HALF_SHIFT = $clog2(HALF);
  localparam int unsigned WINDOW = HALF + 2;  // accumulator words touched by one beat
  localparam int unsigned ACC_EXTRA = 5;
  localparam int unsigned ACC_BITS = WORD_BITS + ACC_EXTRA;
  localparam int unsigned ROW = CTX_BANKS;
  localparam int unsigned SLOTS = SMALL_SLOTS + LARGE_SLOTS;
  localparam int unsigned SLOT_ID_BITS = $clog2(SLOTS);
  localparam int unsigned OP_ROWS_SMALL = (SMALL_WORDS + ROW) / ROW;
  localparam int unsigned OP_ROWS_LARGE = (MAX_WORDS + ROW) / ROW;
  localparam int unsigned OP_ROWS = SMALL_SLOTS * OP_ROWS_SMALL + LARGE_SLOTS * OP_ROWS_LARGE;
  localparam int unsigned OP_ROW_BITS = $clog2(OP_ROWS);
  localparam int unsigned ACC_ROWS_SMALL =
      (((SMALL_WORDS + HALF - 1) / HALF) * HALF + 2 + WINDOW - 1) / WINDOW;
  localparam int unsigned ACC_ROWS_LARGE =
      (((MAX_WORDS + HALF - 1) / HALF) * HALF + 2 + WINDOW - 1) / WINDOW;
  localparam int unsigned ACC_ROWS = SMALL_SLOTS * ACC_ROWS_SMALL + LARGE_SLOTS * ACC_ROWS_LARGE;
  localparam int unsigned ACC_ROW_BITS = $clog2(ACC_ROWS);
  localparam int unsigned BANK_BITS = $clog2(WINDOW);
  localparam int unsigned CACHE_ROWS = 64 / ROW;  // always both entries of the cache

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [ACC_BITS-1:0] acc_t;
  typedef logic [ROW-1:0][WORD_BITS-1:0] row_t;
  typedef logic [SLOT_ID_BITS-1:0] slot_t;
  typedef logic [OP_ROW_BITS-1:0] op_row_t;
  typedef logic [ACC_ROW_BITS-1:0] acc_row_t;
  typedef logic [BANK_BITS-1:0] bank_t;

  typedef enum logic [2:0] {
    SLOT_FREE   = 3'd0,
    SLOT_LOAD   = 3'd1,
    SLOT_RUN    = 3'd2,
    SLOT_FINISH = 3'd3,
    SLOT_DONE   = 3'd4,
    SLOT_HOLD   = 3'd5
  } slot_state_e;

  // c = b_0 * n' first, then m_0 = a_0 * c, while the operand rows are still arriving
  typedef enum logic [2:0] {
    PREP_C_REQ  = 3'd0,
    PREP_C_WAIT = 3'd1,
    PREP_M_REQ  = 3'd2,
    PREP_M_WAIT = 3'd3,
    PREP_DONE   = 3'd4
  } prep_state_e;

  localparam logic [1:0] TARGET_A = 2'd0;
  localparam logic [1:0] TARGET_B = 2'd1;
  localparam logic [1:0] TARGET_N = 2'd2;
  localparam logic [1:0] TARGET_NP = 2'd3;

  // per-beat information carried beside the lanes
  typedef struct packed {
    logic valid;
    slot_t slot;
    logic [6:0] beat;
    logic first;
    logic last;
    logic last_iter;
    logic quot_trigger;
    logic quot_word;  // window word holding t_0 of the next frame, minus one
    logic [6:0] iter;
    words_t words;
    bank_t bank;
    acc_row_t row;
    acc_row_t row_next;
    logic [BANK_BITS:0] guard_word;
    word_t a_word;
    logic b_guard;
    logic a_guard;
    logic [HALF-1:0][WORD_BITS-1:0] b_words;
    logic [HALF-1:0][WORD_BITS-1:0] n_words;
    logic mod_entry;
  } beat_t;

  function automatic op_row_t op_base(input slot_t slot);
    if (slot < slot_t'(SMALL_SLOTS)) return op_row_t'(slot * OP_ROWS_SMALL);
    return op_row_t'(SMALL_SLOTS * OP_ROWS_SMALL + (int'(slot) - SMALL_SLOTS) * OP_ROWS_LARGE);
  endfunction

  function automatic op_row_t op_span(input slot_t slot);
    return op_row_t'((slot < slot_t'(SMALL_SLOTS)) ? OP_ROWS_SMALL : OP_ROWS_LARGE);
  endfunction

  function automatic acc_row_t acc_base(input slot_t slot);
    if (slot < slot_t'(SMALL_SLOTS)) return acc_row_t'(slot * ACC_ROWS_SMALL);
    return acc_row_t'(SMALL_SLOTS * ACC_ROWS_SMALL + (int'(slot) - SMALL_SLOTS) * ACC_ROWS_LARGE);
  endfunction

  function automatic acc_row_t acc_span(input slot_t slot);
    return acc_row_t'((slot < slot_t'(SMALL_SLOTS)) ? ACC_ROWS_SMALL : ACC_ROWS_LARGE);
  endfunction

  function automatic word_t word_of(input row_t row, input logic [2:0] index);
    return row[index];
  endfunction

  // ===========================================================================
  // STATE
  // ===========================================================================
  slot_state_e       slot_state     [     SLOTS];
  prep_state_e       slot_prep      [     SLOTS];
  mul_cmd_t          slot_cmd       [     SLOTS];
  logic        [6:0] slot_beats     [     SLOTS];
  logic        [3:0] slot_rows      [     SLOTS];
  logic        [6:0] slot_iter      [     SLOTS];
  logic              slot_mod       [     SLOTS];
  logic              slot_a_fwd     [     SLOTS];
  logic              slot_b_fwd     [     SLOTS];
  slot_t             slot_a_src     [     SLOTS];
  slot_t             slot_b_src     [     SLOTS];
  logic              slot_a_done    [     SLOTS];
  logic              slot_b_done    [     SLOTS];
  logic        [3:0] slot_a_rows    [     SLOTS];
  logic        [3:0] slot_b_rows    [     SLOTS];
  logic              slot_a0_ok     [     SLOTS];
  logic              slot_b0_ok     [     SLOTS];
  word_t             slot_b0        [     SLOTS];
  logic              slot_b_guard   [     SLOTS];
  logic              slot_a_guard   [     SLOTS];
  word_t             slot_c         [     SLOTS];
  word_t             slot_m         [     SLOTS];
  word_t             slot_a         [     SLOTS];
  logic              slot_pending   [     SLOTS];  // digit or m0 on its way, beat not picked
  bank_t             slot_bank      [     SLOTS];
  acc_row_t          slot_row       [     SLOTS];
  logic              slot_drain     [     SLOTS];
  logic        [3:0] slot_copies    [     SLOTS];

  row_t              op_a_q         [   OP_ROWS];
  row_t              cache_q        [CACHE_ROWS];
  word_t             n_prime_q      [         2];

  logic              clear_all;
  logic              ldmod_busy_q;
  logic              ldmod_entry_q;
  words_t            ldmod_words_q;

  // ===========================================================================
  // COMMAND ACCEPT
  // ===========================================================================
  mul_cmd_t          in_cmd;
  logic              is_product;
  logic              fits_small;
  logic              small_found;
  logic              large_found;
  slot_t             small_free;
  slot_t             large_free;
  logic              alloc_valid;
  slot_t             alloc_slot;
  logic              all_free;
  logic              loader_busy;
  logic              unit_quiet;
  logic              accept;
  logic              accept_product;
  logic              accept_ldmod;
  logic              match_a;
  logic              match_b;
  slot_t             match_a_slot;
  slot_t             match_b_slot;

  always_comb begin
    is_product  = (in_cmd.op == MUL_AB) || (in_cmd.op == MUL_ABPC) || (in_cmd.op == MUL_ABMC);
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

  assign in_cmd = cmd.cmd;
  assign unit_quiet = all_free && !loader_busy && !ldmod_busy_q;
  assign cmd.ready = !abort && !ldmod_busy_q && (is_product ? alloc_valid : unit_quiet);
  assign accept = cmd.valid && cmd.ready;
  assign accept_product = accept && is_product;
  assign accept_ldmod = accept && (in_cmd.op == MUL_LDMOD);
  assign clear_all = abort || (accept && (in_cmd.op == MUL_CLEAR));

  // ===========================================================================
  // LOADS
  // ===========================================================================
  logic        arrive_write;
  logic  [1:0] arrive_target;
  slot_t       arrive_slot;
  logic  [3:0] arrive_row;
  logic        load_rel_valid;
  tag_t        load_rel_tag;

  msl_mmul_load #(
      .SLOT_ID_BITS(SLOT_ID_BITS),
      .DEPTH       (SLOTS + 1)
  ) u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear_all),
      .push_valid   (accept_product || accept_ldmod),
      .push_modulus (accept_ldmod),
      .push_slot    (alloc_slot),
      .push_src_a   (in_cmd.src_a),
      .push_src_b   (in_cmd.src_b),
      .push_words   (in_cmd.words),
      .push_need_a  (accept_ldmod || !match_a),
      .push_need_b  (accept_ldmod || !match_b),
      .push_tag     (in_cmd.tag),
      .rd_req       (ram.rd_req),
      .rd_addr      (ram.rd_addr),
      .rd_mask      (ram.rd_mask),
      .rd_gnt       (ram.rd_gnt),
      .arrive_write (arrive_write),
      .arrive_target(arrive_target),
      .arrive_slot  (arrive_slot),
      .arrive_row   (arrive_row),
      .rel_valid    (load_rel_valid),
      .rel_tag      (load_rel_tag),
      .busy         (loader_busy)
  );

  // words past the value are stored as zero
  row_t   arrive_data;
  words_t arrive_words;
  logic   arrive_a;
  logic   arrive_b;
  logic   arrive_n;
  logic   arrive_np;
  logic   arrive_guard_row;
  word_t  arrive_guard_word;

  always_comb begin
    logic [6:0] limit;
    arrive_words = (arrive_target == TARGET_N) ? ldmod_words_q : slot_cmd[arrive_slot].words;
    limit = (arrive_target == TARGET_N) ? arrive_words : arrive_words + 7'd1;
    for (int unsigned lane = 0; lane < ROW; lane++) begin
      arrive_data[lane] = ({arrive_row, 3'(lane)} < limit) ? ram.rd_data[lane] : '0;
    end
    arrive_a = arrive_write && (arrive_target == TARGET_A);
    arrive_b = arrive_write && (arrive_target == TARGET_B);
    arrive_n = arrive_write && (arrive_target == TARGET_N);
    arrive_np = arrive_write && (arrive_target == TARGET_NP);
    arrive_guard_row = (arrive_row == arrive_words[6:3]);
    arrive_guard_word = word_of(arrive_data, arrive_words[2:0]);
  end

  // ===========================================================================
  // FORWARDED OPERAND COPIES
  // ===========================================================================
  logic        copy_active_q;
  slot_t       copy_dst_q;
  slot_t       copy_src_q;
  logic        copy_to_b_q;
  logic  [3:0] copy_row_q;
  logic        copy_pick;
  slot_t       copy_pick_dst;
  slot_t       copy_pick_src;
  logic        copy_pick_b;
  row_t        copy_data;
  logic        copy_last;
  logic        copy_guard_row;
  logic        copy_stall;
  logic        copy_write;

  always_comb begin
    copy_pick = 1'b0;
    copy_pick_dst = '0;
    copy_pick_src = '0;
    copy_pick_b = 1'b0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (slot_state[slot] == SLOT_LOAD) begin
        if (slot_b_fwd[slot] && !slot_b_done[slot]
            && ((slot_state[slot_b_src[slot]] == SLOT_DONE)
             || (slot_state[slot_b_src[slot]] == SLOT_HOLD))) begin
          copy_pick = 1'b1;
          copy_pick_dst = slot_t'(slot);
          copy_pick_src = slot_b_src[slot];
          copy_pick_b = 1'b1;
        end
        if (slot_a_fwd[slot] && !slot_a_done[slot]
            && ((slot_state[slot_a_src[slot]] == SLOT_DONE)
             || (slot_state[slot_a_src[slot]] == SLOT_HOLD))) begin
          copy_pick = 1'b1;
          copy_pick_dst = slot_t'(slot);
          copy_pick_src = slot_a_src[slot];
          copy_pick_b = 1'b0;
        end
      end
    end
    copy_data = op_a_q[op_base(copy_src_q)+op_row_t'(copy_row_q)];
    copy_last = (copy_row_q == slot_rows[copy_dst_q] - 4'd1);
    copy_guard_row = (copy_row_q == slot_cmd[copy_dst_q].words[6:3]);
    copy_stall = arrive_b && copy_to_b_q;
    copy_write = copy_active_q && !copy_stall;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      copy_active_q <= 1'b0;
      copy_dst_q    <= '0;
      copy_src_q    <= '0;
      copy_to_b_q   <= 1'b0;
      copy_row_q    <= '0;
    end else if (copy_active_q) begin
      if (!copy_stall) begin
        copy_row_q <= copy_row_q + 4'd1;
        if (copy_last) copy_active_q <= 1'b0;
      end
    end else if (copy_pick) begin
      copy_active_q <= 1'b1;
      copy_dst_q    <= copy_pick_dst;
      copy_src_q    <= copy_pick_src;
      copy_to_b_q   <= copy_pick_b;
      copy_row_q    <= '0;
    end
  end

  // ===========================================================================
  // QUOTIENT PATH
  // ===========================================================================
  typedef struct packed {
    logic  valid;
    slot_t slot;
    logic  modulus_pass;  // c = b_0 * n' rather than a quotient digit
    word_t a_word;
  } quot_tag_t;

  logic            win_valid;
  beat_t           win_info;
  acc_t            win_sum      [WINDOW];
  acc_t            win_carry    [WINDOW];

  logic            quot_trigger;
  quot_tag_t       quot_in;
  quot_tag_t       quot_tag_q   [     2];
  word_t           quot_x;
  word_t           quot_y;
  word_t           quot_c;
  word_t           quot_np;
  word_t           t0_terms     [     5];
  word_t           t0_pair      [     2];
  word_t           quotient;
  logic      [6:0] quot_a_index;
  slot_t           quot_slot;

  always_comb begin
    quot_trigger = win_valid && win_info.quot_trigger;
    quot_slot = win_info.slot;
    quot_a_index = win_info.iter + 7'd1;
    quot_in.valid = quot_trigger;
    quot_in.slot = quot_slot;
    quot_in.modulus_pass = 1'b0;
    quot_in.a_word =
        word_of(op_a_q[op_base(quot_slot)+op_row_t'(quot_a_index[6:3])], quot_a_index[2:0]);
    quot_x = t0_pair[0];
    quot_y = t0_pair[1];
    quot_c = slot_c[quot_slot];
    quot_np = n_prime_q[slot_mod[quot_slot]];
  end

  // t_0 of the next frame: word 1 of this one plus the carry out of word 0
  always_comb begin
    logic below;
    below = !win_info.quot_word;
    t0_terms[0] = win_sum[2-below][WORD_BITS-1:0];
    t0_terms[1] = win_carry[2-below][WORD_BITS-1:0];
    t0_terms[2] = word_t'(win_sum[1-below][ACC_BITS-1:WORD_BITS]);
    t0_terms[3] = word_t'(win_carry[1-below][ACC_BITS-1:WORD_BITS]);
    t0_terms[4] = word_t'(win_sum[1-below][WORD_BITS-1:0] != '0);
  end

  msl_mmul_csa #(
      .WIDTH  (WORD_BITS),
      .INPUTS (5),
      .OUTPUTS(2)
  ) u_t0_tree (
      .in_terms (t0_terms),
      .out_terms(t0_pair)
  );

  msl_mmul_quot #(
      .WORD_BITS(WORD_BITS)
  ) u_quot (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear_all),
      .t0_sum  (quot_x),
      .t0_carry(quot_y),
      .op_a    (quot_in.a_word),
      .op_c    (quot_c),
      .n_prime (quot_np),
      .quotient(quotient)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      quot_tag_q[0] <= '0;
      quot_tag_q[1] <= '0;
    end else begin
      quot_tag_q[0] <= quot_in;
      quot_tag_q[1] <= quot_tag_q[0];
    end
  end

  logic  quot_done;
  logic  quot_digit;
  slot_t quot_done_slot;
  assign quot_done = quot_tag_q[1].valid;
  assign quot_digit = quot_done;
  assign quot_done_slot = quot_tag_q[1].slot;

  // PREPARATION PASSES
  logic      prep_pick;
  slot_t     prep_slot;
  logic      prep_modulus;
  quot_tag_t prep_tag_q     [    2];
  word_t     prep_x;
  word_t     prep_y;
  word_t     prep_product;
  logic      prep_done;
  logic      prep_first;
  slot_t     prep_done_slot;

  // A forwarded operand's low word is read from its producer's result as soon as that is
  // complete, so the preparation passes overlap the row copies.
  logic      a0_forwarded   [SLOTS];
  logic      b0_forwarded   [SLOTS];

  function automatic word_t producer_word(input slot_t producer);
    return word_of(op_a_q[op_base(producer)], 3'd0);
  endfunction

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      a0_forwarded[slot] = slot_a_fwd[slot]
          && ((slot_state[slot_a_src[slot]] == SLOT_DONE) || (slot_state[slot_a_src[slot]] == SLOT_HOLD));
      b0_forwarded[slot] = slot_b_fwd[slot]
          && ((slot_state[slot_b_src[slot]] == SLOT_DONE) || (slot_state[slot_b_src[slot]] == SLOT_HOLD));
    end
  end

  always_comb begin
    prep_pick = 1'b0;
    prep_slot = '0;
    prep_modulus = 1'b0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if ((slot_state[slot] == SLOT_LOAD)
          && (((slot_prep[slot] == PREP_C_REQ) && (slot_b0_ok[slot] || b0_forwarded[slot]))
           || ((slot_prep[slot] == PREP_M_REQ) && (slot_a0_ok[slot] || a0_forwarded[slot])))) begin
        prep_pick = 1'b1;
        prep_slot = slot_t'(slot);
        prep_modulus = (slot_prep[slot] == PREP_C_REQ);
      end
    end
    // own rows once the copy has reached them, because a finished copy lets the producer's slot go
    prep_x = prep_modulus ?
        (slot_b0_ok[prep_slot] ? slot_b0[prep_slot] : producer_word(slot_b_src[prep_slot])) :
        (slot_a0_ok[prep_slot] ? word_of(op_a_q[op_base(prep_slot)], 3'd0) :
         producer_word(slot_a_src[prep_slot]));
    prep_y = prep_modulus ? n_prime_q[slot_mod[prep_slot]] : slot_c[prep_slot];
  end

  msl_mmul_low #(
      .WORD_BITS(WORD_BITS)
  ) u_prep (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear_all),
      .op_x   (prep_x),
      .op_y   (prep_y),
      .product(prep_product)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      prep_tag_q[0] <= '0;
      prep_tag_q[1] <= '0;
    end else begin
      prep_tag_q[0] <= '{
          valid: prep_pick,
          slot: prep_slot,
          modulus_pass: prep_modulus,
          a_word: prep_x
      };
      prep_tag_q[1] <= prep_tag_q[0];
    end
  end

  assign prep_done = prep_tag_q[1].valid;
  assign prep_first = prep_done && !prep_tag_q[1].modulus_pass;
  assign prep_done_slot = prep_tag_q[1].slot;

  // ===========================================================================
  // BEAT ISSUE
  // ===========================================================================
  // A beat is chosen two cycles before the lanes (pick), its B row address goes to the RAM in
  // the next cycle (address) and the row is selected into the lane registers after that
  // (select). A slot becomes a candidate in the cycle its quotient digit or m0 pass starts, so
  // the digit leaves its multiplier exactly when a beat picked at once reaches the select stage.
  typedef struct packed {
    logic       valid;
    slot_t      slot;
    logic [6:0] beat;
    logic [6:0] iter;
    logic       last;
    logic       last_iter;
    bank_t      bank;
    acc_row_t   row;
  } stage_t;

  stage_t         address_q;
  stage_t         select_q;
  stage_t         pick_stage;
  slot_t          rr_q;
  logic           candidate     [SLOTS];
  logic           pick_valid;
  slot_t          pick_slot;
  logic           continue_beat;
  acc_row_t       pick_rows;
  bank_t          frame_bank;
  acc_row_t       frame_row;

  // A row written at the pick edge is in the RAM before the address stage reads it.
  logic     [1:0] rows_in       [SLOTS];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic last_copy;
      last_copy = copy_write && copy_last && (copy_dst_q == slot_t'(slot));
      rows_in[slot][0] = slot_a_done[slot] || (last_copy && !copy_to_b_q)
          || (arrive_a && (arrive_slot == slot_t'(slot)) && (slot_a_rows[slot] + 4'd1 == slot_rows[slot]));
      rows_in[slot][1] = slot_b_done[slot] || (last_copy && copy_to_b_q)
          || (arrive_b && (arrive_slot == slot_t'(slot)) && (slot_b_rows[slot] + 4'd1 == slot_rows[slot]));
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic due;
      due = slot_pending[slot] || (quot_trigger && (quot_slot == slot_t'(slot)))
          || (prep_pick && !prep_modulus && (prep_slot == slot_t'(slot)));
      candidate[slot] = due && ((slot_state[slot] == SLOT_RUN)
          || ((slot_state[slot] == SLOT_LOAD) && rows_in[slot][0] && rows_in[slot][1]));
    end

    // the product furthest along goes first, so slots free up sooner; ties go round robin
    pick_valid = 1'b0;
    pick_slot  = '0;
    for (int step = 1; step <= SLOTS; step++) begin
      int index;
      index = int'(rr_q) + step;
      if (index >= SLOTS) index = index - SLOTS;
      if (candidate[index] && (!pick_valid || (slot_iter[index] > slot_iter[pick_slot]))) begin
        pick_valid = 1'b1;
        pick_slot  = slot_t'(index);
      end
    end

    // the beats of one iteration go out back to back
    continue_beat = address_q.valid && !address_q.last;
    pick_stage = '0;
    if (continue_beat) begin
      pick_stage.valid = 1'b1;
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
      pick_stage.valid = pick_valid;
      pick_stage.slot = pick_slot;
      pick_stage.beat = '0;
      pick_stage.iter = slot_iter[pick_slot];
      pick_stage.last_iter = (slot_iter[pick_slot] == slot_cmd[pick_slot].words - 7'd1);
      pick_stage.bank = slot_bank[pick_slot];
      pick_stage.row = slot_row[pick_slot];
      pick_rows = acc_span(pick_slot);
    end
    pick_stage.last = (pick_stage.beat == slot_beats[pick_stage.slot] - 7'd1);

    // window base of the following iteration
    frame_bank = slot_bank[pick_stage.slot] + bank_t'(1);
    frame_row = slot_row[pick_stage.slot];
    if (frame_bank >= bank_t'(WINDOW)) begin
      frame_bank = '0;
      frame_row  = frame_row + acc_row_t'(1);
      if (frame_row >= pick_rows) frame_row = '0;
    end
  end

  // ADDRESS
  logic    [6:0] address_offset;
  logic    [5:0] address_cache_offset;
  op_row_t       b_read_row;
  row_t          b_read_data;
  row_t          select_n_row_q;
  logic    [2:0] select_cache_offset_q;

  always_comb begin
    address_offset = address_q.beat << HALF_SHIFT;
    address_cache_offset = address_offset[5:0] + {slot_mod[address_q.slot], 5'd0};
    if (slot_cmd[address_q.slot].words > words_t'(32)) address_cache_offset = address_offset[5:0];
    b_read_row = op_base(address_q.slot) + op_row_t'(address_offset[6:3]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      address_q             <= '0;
      select_q              <= '0;
      select_n_row_q        <= '0;
      select_cache_offset_q <= '0;
      rr_q                  <= '0;
    end else begin
      address_q <= pick_stage;
      select_q  <= address_q;
      if (address_q.valid) begin
        select_n_row_q        <= cache_q[address_cache_offset[5:3]];
        select_cache_offset_q <= address_cache_offset[2:0];
      end
      if (!continue_beat && pick_valid) rr_q <= pick_slot;
    end
  end

  // SELECT
  logic           issue_valid;
  slot_t          issue_slot;
  logic     [6:0] issue_beat;
  word_t          issue_a;
  word_t          issue_m;
  word_t          issue_a_q;
  word_t          issue_m_q;
  logic           issue_bypass;
  logic           issue_first_bypass;
  beat_t          issue_info;
  logic     [6:0] issue_offset;
  acc_row_t       issue_rows;

  always_comb begin
    issue_valid = select_q.valid;
    issue_slot = select_q.slot;
    issue_beat = select_q.beat;
    issue_bypass = quot_digit && (quot_done_slot == issue_slot);
    issue_first_bypass = prep_first && (prep_done_slot == issue_slot);
    issue_a = (issue_beat != '0) ? issue_a_q
            : issue_bypass ? quot_tag_q[1].a_word
            : issue_first_bypass ? prep_tag_q[1].a_word
            : slot_a[issue_slot];
    issue_m = (issue_beat != '0) ? issue_m_q
            : issue_bypass ? quotient
            : issue_first_bypass ? prep_product
            : slot_m[issue_slot];
    issue_rows = acc_span(issue_slot);
    issue_offset = issue_beat << HALF_SHIFT;

    issue_info = '0;
    issue_info.valid = issue_valid;
    issue_info.slot = issue_slot;
    issue_info.beat = issue_beat;
    issue_info.first = (issue_beat == '0);
    issue_info.last = select_q.last;
    issue_info.last_iter = select_q.last_iter;
    issue_info.quot_trigger = !select_q.last_iter
        && (issue_beat == (((HALF == 1) && (slot_beats[issue_slot] > 7'd1)) ? 7'd1 : 7'd0));
    issue_info.quot_word = ((HALF == 1) && (slot_beats[issue_slot] > 7'd1)) ? 1'b0 : 1'b1;
    issue_info.iter = select_q.iter;
    issue_info.words = slot_cmd[issue_slot].words;
    issue_info.bank = select_q.bank;
    issue_info.row = acc_base(issue_slot) + select_q.row;
    issue_info.row_next = acc_base(issue_slot) +
        ((select_q.row + acc_row_t'(1) >= issue_rows) ? '0 : select_q.row + acc_row_t'(1));
    issue_info.guard_word = (BANK_BITS + 1)'(slot_cmd[issue_slot].words - issue_offset + 7'd1);
    issue_info.a_word = issue_a;
    issue_info.b_guard = slot_b_guard[issue_slot];
    issue_info.a_guard = slot_a_guard[issue_slot];
    issue_info.mod_entry = slot_mod[issue_slot];
    for (int unsigned lane = 0; lane < HALF; lane++) begin
      logic in_value;
      in_value = (issue_offset + 7'(lane)) < slot_cmd[issue_slot].words;
      issue_info.b_words[lane] = in_value ? word_of(b_read_data, issue_offset[2:0] + 3'(lane)) : '0;
      issue_info.n_words[lane] = in_value ?
          word_of(select_n_row_q, select_cache_offset_q + 3'(lane)) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      issue_a_q <= '0;
      issue_m_q <= '0;
    end else if (issue_valid) begin
      issue_a_q <= issue_a;
      issue_m_q <= issue_m;
    end
  end

  // ===========================================================================
  // LANES
  // ===========================================================================
  word_t                   lane_x_q  [LANES];
  word_t                   lane_y_q  [LANES];
  logic  [2*WORD_BITS-1:0] lane_sum  [LANES];
  logic  [2*WORD_BITS-1:0] lane_carry[LANES];
  beat_t                   beat_q    [    4];

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        lane_x_q[lane] <= '0;
        lane_y_q[lane] <= '0;
      end
      for (int unsigned stage = 0; stage < 4; stage++) beat_q[stage] <= '0;
    end else begin
      for (int unsigned lane = 0; lane < HALF; lane++) begin
        lane_x_q[lane]      <= issue_a;
        lane_y_q[lane]      <= issue_info.b_words[lane];
        lane_x_q[HALF+lane] <= issue_m;
        lane_y_q[HALF+lane] <= issue_info.n_words[lane];
      end
      beat_q[0] <= issue_info;
      for (int unsigned stage = 1; stage < 4; stage++) beat_q[stage] <= beat_q[stage-1];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    msl_mmul_lane #(
        .WORD_BITS(WORD_BITS)
    ) u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (clear_all),
        .op_x      (lane_x_q[lane]),
        .op_y      (lane_y_q[lane]),
        .prod_sum  (lane_sum[lane]),
        .prod_carry(lane_carry[lane])
    );
  end

  // ===========================================================================
  // ACCUMULATE
  // ===========================================================================
  beat_t acc_info;
  logic  acc_bypass;
  logic  acc_scrub_busy;

  assign acc_info = beat_q[3];

  // a slot's rows read as zero from its allocation until each is first written
  msl_mmul_acc #(
      .WORD_BITS(WORD_BITS),
      .LANES    (LANES),
      .ACC_BITS (ACC_BITS),
      .ROWS     (ACC_ROWS)
  ) u_acc (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear_all),
      .read_valid     (beat_q[2].valid),
      .read_bank      (beat_q[2].bank),
      .read_row       (beat_q[2].row),
      .read_row_next  (beat_q[2].row_next),
      .beat_valid     (acc_info.valid),
      .beat_first     (acc_info.first),
      .beat_last      (acc_info.last),
      .beat_last_iter (acc_info.last_iter),
      .beat_guard_word(acc_info.guard_word),
      .beat_a_word    (acc_info.a_word),
      .beat_a_guard   (acc_info.a_guard),
      .beat_b_guard   (acc_info.b_guard),
      .beat_b_words   (acc_info.b_words),
      .lane_sum       (lane_sum),
      .lane_carry     (lane_carry),
      .clear_valid    (accept_product),
      .clear_first    (acc_base(alloc_slot)),
      .clear_rows     (acc_span(alloc_slot)),
      .win_valid      (win_valid),
      .win_sum        (win_sum),
      .win_carry      (win_carry),
      .bypass_taken   (acc_bypass),
      .scrub_busy     (acc_scrub_busy)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      win_info <= '0;
    end else begin
      win_info <= acc_info;
    end
  end

  // ===========================================================================
  // RESOLUTION
  // ===========================================================================
  logic  [1:0] res_row_valid;
  slot_t       res_row_slot;
  logic  [3:0] res_row_index [   2];
  row_t        res_row_data  [   2];
  logic        res_done;
  slot_t       res_done_slot;
  word_t       win_n_words   [HALF];

  always_comb begin
    for (int unsigned lane = 0; lane < HALF; lane++) win_n_words[lane] = win_info.n_words[lane];
  end

  msl_mmul_resolve #(
      .WORD_BITS   (WORD_BITS),
      .LANES       (LANES),
      .ACC_BITS    (ACC_BITS),
      .SLOT_ID_BITS(SLOT_ID_BITS)
  ) u_resolve (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear_all),
      .in_valid      (win_valid && win_info.last_iter),
      .in_first      (win_info.first),
      .in_last       (win_info.last),
      .in_slot       (win_info.slot),
      .in_beat       (win_info.beat),
      .in_words      (win_info.words),
      .in_sum        (win_sum),
      .in_carry      (win_carry),
      .in_modulus    (win_n_words),
      .in_guard_bit  (win_info.a_guard && win_info.b_guard),
      .in_n_prime_low(n_prime_q[win_info.mod_entry][1:0]),
      .row_valid     (res_row_valid),
      .row_slot      (res_row_slot),
      .row_index     (res_row_index),
      .row_data      (res_row_data),
      .done_valid    (res_done),
      .done_slot     (res_done_slot)
  );

  // ===========================================================================
  // DRAIN
  // ===========================================================================
  logic        drain_pick;
  slot_t       drain_pick_slot;
  logic        drain_ready;
  slot_t       drain_read_slot;
  logic  [3:0] drain_read_row;
  row_t        drain_read_data;
  logic        drain_done;
  slot_t       drain_done_slot;
  logic        drain_wr_req;
  logic        drain_fwd_valid;
  logic        drain_wb_valid;

  always_comb begin
    drain_pick = 1'b0;
    drain_pick_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if ((slot_state[slot] == SLOT_DONE) && !slot_drain[slot]) begin
        drain_pick = 1'b1;
        drain_pick_slot = slot_t'(slot);
      end
    end
    drain_read_data = op_a_q[op_base(drain_read_slot)+op_row_t'(drain_read_row)];
  end

  msl_mmul_drain #(
      .WORD_BITS(WORD_BITS),
      .SLOT_ID_BITS(SLOT_ID_BITS)
  ) u_drain (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_all),
      .start_valid(drain_pick),
      .start_ready(drain_ready),
      .start_slot (drain_pick_slot),
      .start_cmd  (slot_cmd[drain_pick_slot]),
      .read_slot  (drain_read_slot),
      .read_row   (drain_read_row),
      .read_data  (drain_read_data),
      .wr_req     (drain_wr_req),
      .wr_addr    (ram.wr_addr),
      .wr_mask    (ram.wr_mask),
      .wr_data    (ram.wr_data),
      .wr_gnt     (ram.wr_gnt && !abort),
      .fwd_valid  (drain_fwd_valid),
      .fwd_ready  (fwd.ready && !abort),
      .fwd_cmd    (fwd.cmd),
      .fwd_data   (fwd.data),
      .fwd_beat   (fwd.beat),
      .fwd_last   (fwd.last),
      .wb_valid   (drain_wb_valid),
      .wb_tag     (cmd.wb_tag),
      .done_valid (drain_done),
      .done_slot  (drain_done_slot)
  );

  assign ram.wr_req = drain_wr_req && !abort;
  assign fwd.valid = drain_fwd_valid && !abort;
  assign cmd.wb_valid = drain_wb_valid && !abort;
  assign cmd.rel_valid = load_rel_valid && !abort;
  assign cmd.rel_tag = load_rel_tag;
  assign cmd.flag_valid = 1'b0;
  assign cmd.flag = 1'b0;

  // ===========================================================================
  // MODULUS CACHE
  // ===========================================================================
  logic [2:0] ldmod_row_base;
  assign ldmod_row_base = (ldmod_words_q > words_t'(32)) ? 3'd0 : {ldmod_entry_q, 2'b00};

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      for (int unsigned row = 0; row < CACHE_ROWS; row++) cache_q[row] <= '0;
      n_prime_q[0]  <= '0;
      n_prime_q[1]  <= '0;
      ldmod_busy_q  <= 1'b0;
      ldmod_entry_q <= 1'b0;
      ldmod_words_q <= '0;
    end else begin
      if (accept_ldmod) begin
        ldmod_busy_q  <= 1'b1;
        ldmod_entry_q <= (in_cmd.words > words_t'(32)) ? 1'b0 : in_cmd.mod_sel;
        ldmod_words_q <= in_cmd.words;
        for (int unsigned row = 0; row < CACHE_ROWS; row++) begin
          if ((in_cmd.words > words_t'(32)) || (row / 4 == 32'(in_cmd.mod_sel))) begin
            cache_q[row] <= '0;
          end
        end
      end
      if (arrive_n) cache_q[ldmod_row_base+3'(arrive_row)] <= arrive_data;
      if (arrive_np) begin
        n_prime_q[ldmod_entry_q] <= arrive_data[0];
        ldmod_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      modc.rd_data <= '0;
    end else if (modc.rd_valid) begin
      modc.rd_data <= cache_q[{modc.mod_sel, 2'b00}+3'(modc.slice)];
    end
  end

  // ===========================================================================
  // OPERAND AND RESULT ROWS
  // ===========================================================================
  // the four writers never meet on a row: each serves a slot in a different state
  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      for (int unsigned row = 0; row < OP_ROWS; row++) begin
        op_a_q[row] <= '0;
      end
    end else begin
      if (arrive_a) op_a_q[op_base(arrive_slot)+op_row_t'(arrive_row)] <= arrive_data;
      if (copy_active_q && !copy_to_b_q)
        op_a_q[op_base(copy_dst_q)+op_row_t'(copy_row_q)] <= copy_data;
      for (int unsigned half = 0; half < 2; half++) begin
        if (res_row_valid[half]) begin
          op_a_q[op_base(res_row_slot)+op_row_t'(res_row_index[half])] <= res_row_data[half];
        end
      end
    end
  end

  // B rows are written by loads and copies, and read two cycles ahead of the lanes. A copy that
  // meets a loaded row waits a cycle, because the loaded row cannot.
  logic    b_write;
  op_row_t b_write_row;
  row_t    b_write_data;
  logic    b_scrub_busy;

  always_comb begin
    b_write = arrive_b || (copy_active_q && copy_to_b_q);
    b_write_row = arrive_b ? op_base(arrive_slot) + op_row_t'(arrive_row) :
        op_base(copy_dst_q) + op_row_t'(copy_row_q);
    b_write_data = arrive_b ? arrive_data : copy_data;
  end

  msl_mmul_rows #(
      .ROWS (OP_ROWS),
      .WIDTH(ROW * WORD_BITS)
  ) u_b_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear_all),
      .invalidate      (accept_product),
      .invalidate_first(op_base(alloc_slot)),
      .invalidate_rows (op_span(alloc_slot)),
      .rd_en           (address_q.valid),
      .rd_addr         (b_read_row),
      .rd_data         (b_read_data),
      .wr_en           (b_write),
      .wr_addr         (b_write_row),
      .wr_data         (b_write_data),
      .scrub_busy      (b_scrub_busy)
  );

  logic scrub_busy;
  assign scrub_busy = acc_scrub_busy || b_scrub_busy;

  // ===========================================================================
  // SLOT CONTROL
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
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
        end

        // forwarding references
        if (accept_product && match_a && (match_a_slot == slot_t'(slot))) copies = copies + 4'd1;
        if (accept_product && match_b && (match_b_slot == slot_t'(slot))) copies = copies + 4'd1;
        if (copy_write && copy_last && (copy_src_q == slot_t'(slot))) copies = copies - 4'd1;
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
        if (copy_write && (copy_dst_q == slot_t'(slot))) begin
          if (copy_to_b_q) begin
            if (copy_row_q == '0) begin
              slot_b0[slot]    <= copy_data[0];
              slot_b0_ok[slot] <= 1'b1;
            end
            if (copy_guard_row) begin
              slot_b_guard[slot] <= word_of(copy_data, slot_cmd[slot].words[2:0]) [0];
            end
            if (copy_last) slot_b_done[slot] <= 1'b1;
          end else begin
            if (copy_row_q == '0) slot_a0_ok[slot] <= 1'b1;
            if (copy_guard_row) begin
              slot_a_guard[slot] <= word_of(copy_data, slot_cmd[slot].words[2:0]) [0];
            end
            if (copy_last) slot_a_done[slot] <= 1'b1;
          end
        end

        if ((slot_state[slot] == SLOT_LOAD) && slot_a_done[slot] && slot_b_done[slot]
            && (slot_prep[slot] == PREP_DONE)) begin
          slot_state[slot] <= SLOT_RUN;
        end

        // preparation passes
        if (prep_pick && (prep_slot == slot_t'(slot))) begin
          slot_prep[slot] <= prep_modulus ? PREP_C_WAIT : PREP_M_WAIT;
        end
        if (prep_done && (prep_done_slot == slot_t'(slot))) begin
          if (prep_tag_q[1].modulus_pass) begin
            slot_c[slot]    <= prep_product;
            slot_prep[slot] <= PREP_M_REQ;
          end else begin
            slot_m[slot]    <= prep_product;
            slot_a[slot]    <= prep_tag_q[1].a_word;
            slot_prep[slot] <= PREP_DONE;
          end
        end

        // quotient digits of the following iterations
        if (quot_done && (quot_done_slot == slot_t'(slot))) begin
          slot_m[slot] <= quotient;
          slot_a[slot] <= quot_tag_q[1].a_word;
        end
        if ((quot_trigger && (quot_slot == slot_t'(slot)))
            || (prep_pick && !prep_modulus && (prep_slot == slot_t'(slot)))) begin
          slot_pending[slot] <= 1'b1;
        end

        // iteration issue
        if (pick_stage.valid && (pick_stage.slot == slot_t'(slot))) begin
          if (pick_stage.beat == '0) slot_pending[slot] <= 1'b0;
          if (slot_state[slot] == SLOT_LOAD) slot_state[slot] <= SLOT_RUN;
          if (pick_stage.last) begin
            slot_iter[slot] <= slot_iter[slot] + 7'd1;
            slot_bank[slot] <= frame_bank;
            slot_row[slot]  <= frame_row;
            if (pick_stage.last_iter) slot_state[slot] <= SLOT_FINISH;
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

  assign idle = all_free && !loader_busy && !ldmod_busy_q;

  // slot states as plain codes for the bound checker
  logic [2:0] slot_state_bits[SLOTS];
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) slot_state_bits[slot] = slot_state[slot];
  end

endmodule
