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
  import msl_mmul_pkg::*;

  // ===========================================================================
  // DIMENSIONS
  // ===========================================================================
  localparam int unsigned HALF = LANES / 2;  // words of B (and of N) per beat
  localparam int unsigned WINDOW = HALF + 2;  // accumulator words touched by one beat
  localparam int unsigned ACC_EXTRA = 5;
  localparam int unsigned ACC_BITS = WORD_BITS + ACC_EXTRA;
  localparam int unsigned ROW = CTX_BANKS;
  localparam int unsigned SLOTS = SMALL_SLOTS + LARGE_SLOTS;
  localparam int unsigned SLOT_ID_BITS = $clog2(SLOTS);
  localparam int unsigned OP_ROWS_SMALL = (SMALL_WORDS + ROW) / ROW;
  localparam int unsigned OP_ROWS_LARGE = (MAX_WORDS + ROW) / ROW;
  localparam int unsigned ACC_ROWS_SMALL =
      (((SMALL_WORDS + HALF - 1) / HALF) * HALF + 2 + WINDOW - 1) / WINDOW;
  localparam int unsigned ACC_ROWS_LARGE =
      (((MAX_WORDS + HALF - 1) / HALF) * HALF + 2 + WINDOW - 1) / WINDOW;
  localparam int unsigned ACC_ROWS = SMALL_SLOTS * ACC_ROWS_SMALL + LARGE_SLOTS * ACC_ROWS_LARGE;
  localparam int unsigned ACC_ROW_BITS = $clog2(ACC_ROWS);
  localparam int unsigned BANK_BITS = $clog2(WINDOW);
  localparam int unsigned CACHE_ROWS = 64 / ROW;  // always both entries of the cache
  localparam bit FAST_START = HALF >= 4;  // word 0 final in beat 0 of the last iteration

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [ACC_BITS-1:0] acc_t;
  typedef logic [ROW-1:0][WORD_BITS-1:0] row_t;
  typedef logic [SLOT_ID_BITS-1:0] slot_t;
  typedef logic [ACC_ROW_BITS-1:0] acc_row_t;
  typedef logic [BANK_BITS-1:0] bank_t;

  typedef msl_mmul_beat#(WORD_BITS, HALF, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS)::beat_t beat_t;
  typedef msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS, BANK_BITS, ACC_ROW_BITS) slot_types;

  function automatic acc_row_t acc_base(input slot_t slot);
    return acc_row_t'(slot_base(int'(slot), SMALL_SLOTS, ACC_ROWS_SMALL, ACC_ROWS_LARGE));
  endfunction

  function automatic acc_row_t acc_span(input slot_t slot);
    return acc_row_t'(slot_span(int'(slot), SMALL_SLOTS, ACC_ROWS_SMALL, ACC_ROWS_LARGE));
  endfunction

  // ===========================================================================
  // SLOT CONTROL
  // ===========================================================================
  slot_types::view_t              slot_view       [     SLOTS];
  word_t                          slot_b0         [     SLOTS];
  logic                           slot_b_guard    [     SLOTS];
  logic                           slot_a_guard    [     SLOTS];
  word_t                          slot_c          [     SLOTS];
  word_t                          slot_m          [     SLOTS];
  word_t                          slot_a          [     SLOTS];

  row_t                           cache_q         [CACHE_ROWS];
  word_t                          n_prime_q       [         2];
  logic                           clear_all;
  logic                           ldmod_busy_q;
  logic                           ldmod_entry_q;
  words_t                         ldmod_words_q;

  mul_cmd_t                       in_cmd;
  logic                           is_product;
  logic                           alloc_valid;
  slot_t                          alloc_slot;
  logic                           all_free;
  logic                           loader_busy;
  logic                           unit_quiet;
  logic                           accept;
  logic                           accept_product;
  logic                           accept_ldmod;
  logic                           load_rel_valid;

  slot_types::arrive_t            arrive;
  row_t                           arrive_data;

  slot_types::copy_read_t         copy_read;
  logic                           copy_read_ok;
  row_t                           copy_data;
  slot_types::copy_t              copy;

  slot_types::pass_t              prep_pass;
  slot_types::pass_done_t         prep_result;
  logic                           prep_start;
  slot_types::digit_start_t       quot_start;
  slot_types::digit_t             quot_result;
  word_t                          quotient;
  slot_types::pick_t              pick;

  logic                     [1:0] res_row_valid;
  slot_t                          res_row_slot;
  logic                     [3:0] res_row_index   [         2];
  row_t                           res_row_data    [         2];
  slot_t                          view_slot;
  word_t                          view_words      [     2*ROW];
  logic                           res_done;
  slot_t                          res_done_slot;
  logic                           drain_pick;
  slot_t                          drain_pick_slot;
  logic                           drain_ready;
  logic                           drain_done;
  slot_t                          drain_done_slot;

  msl_mmul_slots #(
      .WORD_BITS   (WORD_BITS),
      .LANES       (LANES),
      .SMALL_SLOTS (SMALL_SLOTS),
      .LARGE_SLOTS (LARGE_SLOTS),
      .SMALL_WORDS (SMALL_WORDS),
      .SLOT_ID_BITS(SLOT_ID_BITS),
      .ACC_ROW_BITS(ACC_ROW_BITS),
      .BANK_BITS   (BANK_BITS)
  ) u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear_all),
      .in_cmd         (in_cmd),
      .accept_product (accept_product),
      .alloc_valid    (alloc_valid),
      .alloc_slot     (alloc_slot),
      .all_free       (all_free),
      .accept_ldmod   (accept_ldmod),
      .ldmod_words    (ldmod_words_q),
      .rd_req         (ram.rd_req),
      .rd_addr        (ram.rd_addr),
      .rd_mask        (ram.rd_mask),
      .rd_gnt         (ram.rd_gnt),
      .rd_data        (ram.rd_data),
      .rel_valid      (load_rel_valid),
      .rel_tag        (cmd.rel_tag),
      .loader_busy    (loader_busy),
      .arrive         (arrive),
      .arrive_data    (arrive_data),
      .copy_read      (copy_read),
      .copy_read_ok   (copy_read_ok),
      .copy_data      (copy_data),
      .copy           (copy),
      .prep_pass      (prep_pass),
      .prep_result    (prep_result),
      .quot_start     (quot_start),
      .quot_result    (quot_result),
      .pick           (pick),
      .res_row_valid  (res_row_valid),
      .res_row_slot   (res_row_slot),
      .res_row_index  (res_row_index),
      .res_done       (res_done),
      .res_done_slot  (res_done_slot),
      .drain_pick     (drain_pick),
      .drain_ready    (drain_ready),
      .drain_pick_slot(drain_pick_slot),
      .drain_done     (drain_done),
      .drain_done_slot(drain_done_slot),
      .slot_view      (slot_view),
      .slot_b0        (slot_b0),
      .slot_b_guard   (slot_b_guard),
      .slot_a_guard   (slot_a_guard),
      .slot_c         (slot_c),
      .slot_m         (slot_m),
      .slot_a         (slot_a)
  );

  // ===========================================================================
  // COMMAND ACCEPT
  // ===========================================================================
  assign in_cmd = cmd.cmd;
  assign is_product = (in_cmd.op == MUL_AB) || (in_cmd.op == MUL_ABPC) || (in_cmd.op == MUL_ABMC);
  assign unit_quiet = all_free && !loader_busy && !ldmod_busy_q;
  assign cmd.ready = !abort && !ldmod_busy_q && (is_product ? alloc_valid : unit_quiet);
  assign accept = cmd.valid && cmd.ready;
  assign accept_product = accept && is_product;
  assign accept_ldmod = accept && (in_cmd.op == MUL_LDMOD);
  assign clear_all = abort || (accept && (in_cmd.op == MUL_CLEAR));

  // ===========================================================================
  // OPERAND AND RESULT ROWS
  // ===========================================================================
  slot_types::word_read_t quot_read;
  word_t                  quot_a_word;
  word_t                  a_low            [SLOTS];
  slot_types::row_read_t  drain_read;
  row_t                   drain_read_data;
  slot_types::row_read_t  b_read;
  row_t                   b_read_data;
  logic                   store_scrub_busy;

  msl_mmul_store #(
      .WORD_BITS   (WORD_BITS),
      .SMALL_SLOTS (SMALL_SLOTS),
      .LARGE_SLOTS (LARGE_SLOTS),
      .SLOT_ID_BITS(SLOT_ID_BITS),
      .ROWS_SMALL  (OP_ROWS_SMALL),
      .ROWS_LARGE  (OP_ROWS_LARGE)
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear_all),
      .invalidate     (accept_product),
      .invalidate_slot(alloc_slot),
      .arrive         (arrive),
      .arrive_data    (arrive_data),
      .copy_read      (copy_read),
      .copy_read_ok   (copy_read_ok),
      .copy_data      (copy_data),
      .copy           (copy),
      .res_row_valid  (res_row_valid),
      .res_row_slot   (res_row_slot),
      .res_row_index  (res_row_index),
      .res_row_data   (res_row_data),
      .quot_read      (quot_read),
      .quot_word      (quot_a_word),
      .a_low          (a_low),
      .drain_read     (drain_read),
      .drain_data     (drain_read_data),
      .b_read         (b_read),
      .b_read_data    (b_read_data),
      .scrub_busy     (store_scrub_busy)
  );

  // ===========================================================================
  // QUOTIENT PATH
  // ===========================================================================
  typedef struct packed {
    logic  valid;
    slot_t slot;
    word_t a_word;
  } quot_tag_t;

  logic      win_valid;
  beat_t     win_info;
  acc_t      win_sum   [WINDOW];
  acc_t      win_carry [WINDOW];

  quot_tag_t quot_tag_q[     2];
  word_t     t0_sum;
  word_t     t0_carry;
  word_t     a_times_c;
  word_t     a_word_q;

  assign quot_start = '{valid: win_valid && win_info.quot_trigger, slot: win_info.slot};

  msl_mmul_t0 #(
      .WORD_BITS(WORD_BITS),
      .ACC_BITS (ACC_BITS),
      .WORDS    (WINDOW)
  ) u_t0 (
      .win_sum  (win_sum),
      .win_carry(win_carry),
      .below    (!win_info.quot_word),
      .t0_sum   (t0_sum),
      .t0_carry (t0_carry)
  );

  msl_mmul_quot #(
      .WORD_BITS(WORD_BITS)
  ) u_quot (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear_all),
      .t0_sum   (t0_sum),
      .t0_carry (t0_carry),
      .n_prime  (n_prime_q[slot_view[quot_start.slot].mod]),
      .a_times_c(a_times_c),
      .quotient (quotient)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      quot_tag_q[0] <= '0;
      quot_tag_q[1] <= '0;
    end else begin
      quot_tag_q[0] <= '{valid: quot_start.valid, slot: quot_start.slot, a_word: a_word_q};
      quot_tag_q[1] <= quot_tag_q[0];
    end
  end

  assign quot_result = '{
          valid: quot_tag_q[1].valid,
          slot: quot_tag_q[1].slot,
          a_word: quot_tag_q[1].a_word,
          digit: quotient
      };

  // ===========================================================================
  // WORD 0 AHEAD OF THE RESOLVE PIPE
  // ===========================================================================
  logic  head_valid;
  slot_t head_slot;
  word_t head_word;

  if (FAST_START) begin : g_head
    msl_mmul_head #(
        .WORD_BITS(WORD_BITS),
        .LANES    (LANES),
        .ACC_BITS (ACC_BITS)
    ) u_head (
        .win_sum     (win_sum),
        .win_carry   (win_carry),
        .modulus_low (win_info.n_words[0]),
        .modulus_next(win_info.n_words[1][1:0]),
        .n_prime_low (n_prime_q[win_info.mod_entry][1:0]),
        .word0       (head_word)
    );

    assign head_valid = win_valid && win_info.first && win_info.last_iter;
  end else begin : g_no_head
    assign head_word  = '0;
    assign head_valid = 1'b0;
  end

  assign head_slot = win_info.slot;

  // ===========================================================================
  // PREPARATION PASSES
  // ===========================================================================
  msl_mmul_prep #(
      .WORD_BITS   (WORD_BITS),
      .SLOTS       (SLOTS),
      .SLOT_ID_BITS(SLOT_ID_BITS),
      .BANK_BITS   (BANK_BITS),
      .ACC_ROW_BITS(ACC_ROW_BITS)
  ) u_prep (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear_all),
      .slot_view (slot_view),
      .slot_b0   (slot_b0),
      .slot_c    (slot_c),
      .n_prime   (n_prime_q),
      .a_low     (a_low),
      .head_valid(head_valid),
      .head_slot (head_slot),
      .head_word (head_word),
      .pass      (prep_pass),
      .pass_start(prep_start),
      .result    (prep_result)
  );

  // ===========================================================================
  // BEAT ISSUE
  // ===========================================================================
  word_t issue_a;
  word_t issue_m;
  beat_t issue_info;

  msl_mmul_issue #(
      .WORD_BITS   (WORD_BITS),
      .LANES       (LANES),
      .SMALL_SLOTS (SMALL_SLOTS),
      .LARGE_SLOTS (LARGE_SLOTS),
      .SLOT_ID_BITS(SLOT_ID_BITS),
      .ACC_ROW_BITS(ACC_ROW_BITS),
      .BANK_BITS   (BANK_BITS),
      .ROWS_SMALL  (ACC_ROWS_SMALL),
      .ROWS_LARGE  (ACC_ROWS_LARGE),
      .CACHE_ROWS  (CACHE_ROWS)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear_all),
      .slot_view    (slot_view),
      .slot_b_guard (slot_b_guard),
      .slot_a_guard (slot_a_guard),
      .slot_m       (slot_m),
      .slot_a       (slot_a),
      .arrive       (arrive),
      .copy         (copy),
      .quot_start   (quot_start),
      .prep_pass    (prep_pass),
      .prep_start   (prep_start),
      .quot_result  (quot_result),
      .prep_result  (prep_result),
      .b_read       (b_read),
      .b_read_data  (b_read_data),
      .cache_rows   (cache_q),
      .view_words   (view_words),
      .res_row_valid(res_row_valid),
      .res_row_slot (res_row_slot),
      .res_row_index(res_row_index),
      .res_row_data (res_row_data),
      .pick         (pick),
      .issue_a      (issue_a),
      .issue_m      (issue_m),
      .issue_info   (issue_info)
  );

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

  // a_{i+1} is read from the A rows in the lane stages, for a * c and the slot's a register. A
  // streamed start has no A rows yet, and its a_1 is word 1 of its B words.
  word_t a_next_word;

  if (FAST_START) begin : g_stream_a
    assign a_next_word = beat_q[3].stream_a ? beat_q[3].b_words[1] : quot_a_word;
  end else begin : g_no_stream_a
    assign a_next_word = quot_a_word;
  end

  assign quot_read = '{
          en: beat_q[1].valid && beat_q[1].quot_trigger,
          slot: beat_q[1].slot,
          index: beat_q[1].iter + 7'd1
      };

  // A * C AHEAD OF THE QUOTIENT PATH
  // a_{i+1} * c is formed from the accumulate stage on, so the quotient path's last stage adds
  // one word to t_0 * n' instead of ten more digit products.
  msl_mmul_low #(
      .WORD_BITS(WORD_BITS)
  ) u_a_times_c (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear_all),
      .op_x   (a_next_word),
      .op_y   (slot_c[beat_q[3].slot]),
      .product(a_times_c)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      a_word_q <= '0;
    end else begin
      a_word_q <= a_next_word;
    end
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
  word_t win_n_words[HALF];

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
      .done_slot     (res_done_slot),
      .view_slot     (view_slot),
      .view_words    (view_words)
  );

  // ===========================================================================
  // DRAIN
  // ===========================================================================
  logic drain_wr_req;
  logic drain_fwd_valid;
  logic drain_wb_valid;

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
      .start_cmd  (slot_view[drain_pick_slot].cmd),
      .read_en    (drain_read.en),
      .read_slot  (drain_read.slot),
      .read_row   (drain_read.row),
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
      if (arrive.n) cache_q[ldmod_row_base+3'(arrive.row)] <= arrive_data;
      if (arrive.np) begin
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

  logic scrub_busy;
  assign scrub_busy = acc_scrub_busy || store_scrub_busy;

  assign idle = all_free && !loader_busy && !ldmod_busy_q;

  // The testbench reads the picked pass by this name.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t prep_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  assign prep_slot = prep_pass.slot;

  // SLOT FIELDS FOR THE BOUND CHECKER
  logic     [2:0] slot_state_bits[SLOTS];
  mul_cmd_t       slot_cmd       [SLOTS];
  logic           slot_mod       [SLOTS];
  slot_t          slot_b_src     [SLOTS];

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_state_bits[slot] = slot_view[slot].state;
      slot_cmd[slot] = slot_view[slot].cmd;
      slot_mod[slot] = slot_view[slot].mod;
      slot_b_src[slot] = slot_view[slot].b_src;
    end
  end

endmodule
