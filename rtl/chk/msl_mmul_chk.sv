// Port handshakes, squash on abort and the output bound of msl_mmul
module msl_mmul_chk #(
    parameter int unsigned WORD_BITS = 64,
    parameter int unsigned SLOTS = 12,
    parameter int unsigned SLOT_ID_BITS = 4,
    parameter int unsigned CACHE_ROWS = 8,
    parameter int unsigned MAX_WORDS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input logic                                                       cmd_valid,
    input logic                                                       cmd_ready,
    input msl_pkg::mul_cmd_t                                          cmd_bits,
    input logic                                                       rel_valid,
    input logic                                                       wb_valid,
    input logic                                                       rd_req,
    input logic                                                       rd_gnt,
    input msl_pkg::ctx_addr_t                                         rd_addr,
    input logic                                                       wr_req,
    input logic                                                       wr_gnt,
    input msl_pkg::ctx_addr_t                                         wr_addr,
    input logic               [msl_pkg::CTX_BANKS-1:0]                wr_mask,
    input logic               [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] wr_data,
    input logic                                                       fwd_valid,
    input logic                                                       fwd_ready,
    input msl_pkg::mul_cmd_t                                          fwd_cmd,
    input logic               [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] fwd_data,
    input logic               [                   3:0]                fwd_beat,
    input logic                                                       fwd_last,

    // internal state
    input logic                                                      accept_product,
    input logic              [                   2:0]                slot_state_bits  [     SLOTS],
    input msl_pkg::mul_cmd_t                                         slot_cmd         [     SLOTS],
    input logic                                                      slot_mod         [     SLOTS],
    input logic              [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] cache_rows       [CACHE_ROWS],
    input logic                                                      arrive_a,
    input logic                                                      arrive_b,
    input logic                                                      arrive_guard_row,
    input logic              [         WORD_BITS-1:0]                arrive_guard_word,
    input logic              [                   1:0]                res_row_valid,
    input logic              [      SLOT_ID_BITS-1:0]                res_row_slot,
    input logic              [                   3:0]                res_row_index    [         2],
    input logic              [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] res_row_data     [         2],
    input logic                                                      res_done,
    input logic              [      SLOT_ID_BITS-1:0]                res_done_slot,
    input logic                                                      acc_bypass,
    input logic                                                      copy_write,
    input logic                                                      copy_to_a,
    input logic                                                      copy_to_b,
    input logic                                                      copy_stream,
    input logic                                                      copy_read_en,
    input logic                                                      drain_read_en,
    input logic              [                   3:0]                copy_read_row,
    input logic              [                   3:0]                drain_read_row,
    input logic                                                      scrub_busy,
    input logic                                                      clear_all,
    input logic                                                      pick_valid,
    input logic              [      SLOT_ID_BITS-1:0]                pick_slot,
    input logic              [                   6:0]                pick_beat,
    input logic                                                      drain_done,
    input logic              [      SLOT_ID_BITS-1:0]                drain_done_slot,
    input logic                                                      head_valid,
    input logic              [      SLOT_ID_BITS-1:0]                head_slot,
    input logic              [         WORD_BITS-1:0]                head_word,
    input logic                                                      prep_start,
    input logic                                                      stream_valid,
    input logic                                                      stream_last,
    input msl_pkg::words_t                                           stream_words,
    input logic                                                      stream_guard,
    input logic              [      SLOT_ID_BITS-1:0]                stream_source,
    input logic              [      SLOT_ID_BITS-1:0]                view_slot,
    input logic                                                      lane_valid,
    input logic              [      SLOT_ID_BITS-1:0]                lane_slot,
    input logic              [                   6:0]                lane_beat
);

  import msl_pkg::*;

  localparam int unsigned ROW = CTX_BANKS;
  localparam int unsigned MAX_ROWS = 9;
  localparam int unsigned VALUE_BITS = MAX_ROWS * ROW * WORD_BITS;
  localparam logic [2:0] STATE_FREE = 3'd0;
  localparam logic [2:0] STATE_HOLD = 3'd5;

  // HANDSHAKES
  read_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      rd_req && !rd_gnt |=> rd_req && $stable(
      rd_addr
  ));

  write_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      wr_req && !wr_gnt |=> wr_req && $stable(
      wr_addr
  ) && $stable(
      wr_mask
  ) && $stable(
      wr_data
  ));

  forward_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      fwd_valid && !fwd_ready |=> fwd_valid && $stable(
      fwd_data
  ) && $stable(
      fwd_beat
  ) && $stable(
      fwd_last
  ) && $stable(
      fwd_cmd
  ));

  // SQUASH
  abort_silences_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort |-> !wr_req && !fwd_valid && !rel_valid && !wb_valid);

  abort_clears_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort |=> !wr_req && !fwd_valid && !rel_valid && !wb_valid);

  // FORWARDING SOURCES
  // At most one of our own pending MUL_AB products may name a source register as its destination.
  logic [SLOT_ID_BITS:0] a_matches;
  logic [SLOT_ID_BITS:0] b_matches;

  always_comb begin
    a_matches = '0;
    b_matches = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if ((slot_state_bits[slot] != STATE_FREE) && (slot_state_bits[slot] != STATE_HOLD)
          && (slot_cmd[slot].op == MUL_AB)) begin
        if (slot_cmd[slot].dst == cmd_bits.src_a) a_matches = a_matches + 1'b1;
        if (slot_cmd[slot].dst == cmd_bits.src_b) b_matches = b_matches + 1'b1;
      end
    end
  end

  product_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_product |-> (32'(cmd_bits.words) <= MAX_WORDS));

  single_producer :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_product |-> (a_matches <= 1) && (b_matches <= 1));

  // OPERAND CONTRACT
  // Inputs below 2N leave at most one bit in the guard word.
  guard_word_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arrive_a || arrive_b) && arrive_guard_row |-> (arrive_guard_word >> 1) == '0);

  // OUTPUT BOUND
  // Result rows are collected per slot and the finished value is compared with 2N from the cache.
  logic [  VALUE_BITS-1:0] result_q     [SLOTS];
  logic                    check_q;
  logic [SLOT_ID_BITS-1:0] check_slot_q;
  logic                    below_twice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q <= 1'b0;
      check_slot_q <= '0;
    end else begin
      check_q <= res_done && !abort;
      check_slot_q <= res_done_slot;
      for (int unsigned half = 0; half < 2; half++) begin
        if (res_row_valid[half]) begin
          for (int unsigned word = 0; word < ROW; word++) begin
            result_q[res_row_slot][(res_row_index[half]*ROW+word)*WORD_BITS+:WORD_BITS]
                <= res_row_data[half][word];
          end
        end
      end
    end
  end

  always_comb begin
    logic        [VALUE_BITS-1:0] modulus;
    logic        [VALUE_BITS-1:0] value;
    int unsigned                  base;
    int unsigned                  words;
    words = int'(slot_cmd[check_slot_q].words);
    base = ((words > 32) || !slot_mod[check_slot_q]) ? 0 : 32;
    modulus = '0;
    for (int unsigned word = 0; word < 64; word++) begin
      if (word < words) begin
        modulus[word*WORD_BITS+:WORD_BITS] = cache_rows[(base+word)/ROW][(base+word)%ROW];
      end
    end
    value = '0;
    for (int unsigned word = 0; word <= 64; word++) begin
      if (word <= words)
        value[word*WORD_BITS+:WORD_BITS] = result_q[check_slot_q][word*WORD_BITS+:WORD_BITS];
    end
    below_twice = (value < (modulus << 1));
  end

  // ACCUMULATOR
  accumulator_bypass_taken :
  cover property (@(posedge clk) disable iff (!rst_n) acc_bypass);

  // SLOT PROTOCOL
  // The issue, resolve and drain units name only slots that hold a product.
  pick_names_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n || clear_all)
      pick_valid |-> slot_state_bits[pick_slot] != STATE_FREE);

  resolve_names_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n || clear_all)
      res_done |-> slot_state_bits[res_done_slot] != STATE_FREE);

  drain_names_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n || clear_all)
      drain_done |-> slot_state_bits[drain_done_slot] != STATE_FREE);

  // STORE PORTS
  // Each store has one write port and each result RAM one read port.
  copy_misses_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_write |-> !(copy_to_a && arrive_a) && !(copy_to_b && arrive_b));

  copy_misses_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_read_en && drain_read_en |-> copy_read_row[0] != drain_read_row[0]);

  copy_streams_row :
  cover property (@(posedge clk) disable iff (!rst_n) copy_stream);

  scrub_finished :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(scrub_busy));

  result_below_twice_modulus :
  assert property (@(posedge clk) disable iff (!rst_n || abort) check_q |-> below_twice);

  // DEPENDENT START
  logic [WORD_BITS-1:0] head_word_q [SLOTS];
  logic                 head_seen_q [SLOTS];
  logic                 row0_leaves;

  assign row0_leaves = res_row_valid[0] && (res_row_index[0] == '0);

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (!rst_n || clear_all) begin
        head_seen_q[slot] <= 1'b0;
        head_word_q[slot] <= '0;
      end else if (head_valid && (head_slot == SLOT_ID_BITS'(slot))) begin
        head_seen_q[slot] <= 1'b1;
        head_word_q[slot] <= head_word;
      end else if (row0_leaves && (res_row_slot == SLOT_ID_BITS'(slot))) begin
        head_seen_q[slot] <= 1'b0;
      end
    end
  end

  // word 0 formed ahead of the resolve pipe is the word the pipe writes
  head_matches_row :
  assert property (@(posedge clk) disable iff (!rst_n || clear_all)
      row0_leaves && head_seen_q[res_row_slot] |-> res_row_data[0][0] == head_word_q[res_row_slot]);

  // a streamed beat finds its producer's words in the last stage of the pipe or its rows
  stream_word_found :
  assert property (@(posedge clk) disable iff (!rst_n || clear_all)
      stream_valid |-> (view_slot == stream_source)
      || ((res_row_valid != '0) && (res_row_slot == stream_source)));

  // b_s of a streamed B leaves the pipe in the row of word s as the last beat is selected
  logic guard_half;
  assign guard_half = stream_words[3];

  stream_guard_found :
  assert property (@(posedge clk) disable iff (!rst_n || clear_all)
      stream_valid && stream_last |-> res_row_valid[guard_half] && (res_row_slot == stream_source)
      && (res_row_index[guard_half] == stream_words[6:3]));

  stream_start_taken :
  cover property (@(posedge clk) disable iff (!rst_n) prep_start && pick_valid);

  stream_guard_set :
  cover property (@(posedge clk) disable iff (!rst_n) stream_valid && stream_last && stream_guard);

  // PICK TO LANES
  // Every beat, streamed or not, reaches the lane registers three cycles after its pick, so two
  // beats never meet in one lane cycle.
  pick_reaches_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || clear_all)
      pick_valid |-> ##3 lane_valid && (lane_slot == $past(
      pick_slot, 3
  )) && (lane_beat == $past(
      pick_beat, 3
  )));

  lanes_follow_pick :
  assert property (@(posedge clk) disable iff (!rst_n || clear_all) lane_valid |-> $past(
      pick_valid, 3
  ));

endmodule

bind msl_mmul msl_mmul_chk #(
    .WORD_BITS(WORD_BITS),
    .SLOTS(SLOTS),
    .SLOT_ID_BITS(SLOT_ID_BITS),
    .CACHE_ROWS(CACHE_ROWS),
    .MAX_WORDS(MAX_WORDS)
) u_msl_mmul_chk (
    .clk(clk),
    .rst_n(rst_n),
    .abort(abort),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .cmd_bits(in_cmd),
    .rel_valid(cmd.rel_valid),
    .wb_valid(cmd.wb_valid),
    .rd_req(ram.rd_req),
    .rd_gnt(ram.rd_gnt),
    .rd_addr(ram.rd_addr),
    .wr_req(ram.wr_req),
    .wr_gnt(ram.wr_gnt),
    .wr_addr(ram.wr_addr),
    .wr_mask(ram.wr_mask),
    .wr_data(ram.wr_data),
    .fwd_valid(fwd.valid),
    .fwd_ready(fwd.ready),
    .fwd_cmd(fwd.cmd),
    .fwd_data(fwd.data),
    .fwd_beat(fwd.beat),
    .fwd_last(fwd.last),
    .accept_product(accept_product),
    .slot_state_bits(slot_state_bits),
    .slot_cmd(slot_cmd),
    .slot_mod(slot_mod),
    .cache_rows(cache_q),
    .arrive_a(arrive.a),
    .arrive_b(arrive.b),
    .arrive_guard_row(arrive.guard_row),
    .arrive_guard_word(arrive.guard_word),
    .res_row_valid(res_row_valid),
    .res_row_slot(res_row_slot),
    .res_row_index(res_row_index),
    .res_row_data(res_row_data),
    .res_done(res_done),
    .res_done_slot(res_done_slot),
    .acc_bypass(acc_bypass),
    .copy_write(copy.write),
    .copy_to_a(copy.to_a),
    .copy_to_b(copy.to_b),
    .copy_stream(copy_read.stream),
    .copy_read_en(copy_read.en),
    .drain_read_en(drain_read.en),
    .copy_read_row(copy_read.row),
    .drain_read_row(drain_read.row),
    .scrub_busy(scrub_busy),
    .clear_all(clear_all),
    .pick_valid(pick.valid),
    .pick_slot(pick.slot),
    .pick_beat(pick.beat),
    .drain_done(drain_done),
    .drain_done_slot(drain_done_slot),
    .head_valid(head_valid),
    .head_slot(head_slot),
    .head_word(head_word),
    .prep_start(prep_start),
    .stream_valid(issue_info.valid && issue_info.stream),
    .stream_last(issue_info.last),
    .stream_words(issue_info.words),
    .stream_guard(issue_info.b_guard),
    .stream_source(slot_b_src[issue_info.slot]),
    .view_slot(view_slot),
    .lane_valid(beat_q[0].valid),
    .lane_slot(beat_q[0].slot),
    .lane_beat(beat_q[0].beat)
);
