// Operand and modulus loads from the operand RAM, in command order
module msl_mmul_load #(
    parameter int unsigned SLOT_ID_BITS = 4,
    parameter int unsigned DEPTH = 13
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // load requests
    input logic                                  push_valid,
    input logic                                  push_modulus,  // MUL_LDMOD: N rows, then n'
    input logic               [SLOT_ID_BITS-1:0] push_slot,
    input msl_pkg::ctx_addr_t                    push_src_a,
    input msl_pkg::ctx_addr_t                    push_src_b,
    input msl_pkg::words_t                       push_words,
    input logic                                  push_need_a,
    input logic                                  push_need_b,
    input msl_pkg::tag_t                         push_tag,

    // operand RAM read side
    output logic                                        rd_req,
    output msl_pkg::ctx_addr_t                          rd_addr,
    output logic               [msl_pkg::CTX_BANKS-1:0] rd_mask,
    input  logic                                        rd_gnt,

    // read data placement, aligned with rd_data
    output logic                             arrive_write,
    output logic          [             1:0] arrive_target,
    output logic          [SLOT_ID_BITS-1:0] arrive_slot,
    output logic          [             3:0] arrive_row,
    output logic                             next_write,     // arrive_write of the next cycle
    output logic          [             1:0] next_target,
    output logic                             rel_valid,
    output msl_pkg::tag_t                    rel_tag,
    output logic                             busy
);

  import msl_pkg::*;

  localparam logic [1:0] TARGET_A = 2'd0;
  localparam logic [1:0] TARGET_B = 2'd1;
  localparam logic [1:0] TARGET_N = 2'd2;
  localparam logic [1:0] TARGET_NP = 2'd3;
  localparam int unsigned ROW = CTX_BANKS;
  localparam int unsigned LATENCY = 2;

  typedef struct packed {
    logic                    modulus;
    logic [SLOT_ID_BITS-1:0] slot;
    ctx_addr_t               src_a;
    ctx_addr_t               src_b;
    words_t                  words;
    logic                    need_a;
    logic                    need_b;
    tag_t                    tag;
  } entry_t;

  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic [1:0]              target;
    logic [SLOT_ID_BITS-1:0] slot;
    logic [3:0]              row;
    logic                    last;
    tag_t                    tag;
  } flight_t;

  // REQUEST QUEUE
  entry_t                       push_entry;
  entry_t                       head;
  logic                         head_valid;
  logic                         head_pop;
  logic   [$clog2(DEPTH+1)-1:0] queue_count;
  logic                         queue_ready;

  assign push_entry = '{
          modulus: push_modulus,
          slot: push_slot,
          src_a: push_src_a,
          src_b: push_src_b,
          words: push_words,
          need_a: push_need_a,
          need_b: push_need_b,
          tag: push_tag
      };

  msl_fifo #(
      .DATA_BITS($bits(entry_t)),
      .DEPTH    (DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .in_valid (push_valid),
      .in_ready (queue_ready),
      .in_data  (push_entry),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (queue_count)
  );

  // PHASE SEQUENCING
  typedef enum logic [1:0] {
    PHASE_FIRST  = 2'd0,
    PHASE_SECOND = 2'd1,
    PHASE_EMPTY  = 2'd2
  } phase_e;

  phase_e          phase_q;
  logic      [3:0] row_q;
  logic      [3:0] first_rows;
  logic      [3:0] second_rows;
  logic            first_needed;
  logic            second_needed;
  logic      [3:0] phase_rows;
  logic            phase_needed;
  ctx_addr_t       phase_base;
  logic      [1:0] phase_target;
  logic      [6:0] phase_limit;
  logic      [6:0] words_left;
  logic            phase_last_row;
  logic            entry_last;
  logic            issue;
  flight_t         flight_q       [LATENCY];
  flight_t         issue_flight;

  always_comb begin
    first_rows = head.modulus ? 4'((head.words + 7'd7) >> 3) : 4'((head.words + 7'd8) >> 3);
    second_rows = head.modulus ? 4'd1 : first_rows;
    first_needed = head.modulus ? 1'b1 : head.need_b;
    second_needed = head.modulus ? 1'b1 : head.need_a;
    phase_rows = (phase_q == PHASE_FIRST) ? first_rows : second_rows;
    phase_needed  = (phase_q == PHASE_FIRST) ? first_needed
                  : (phase_q == PHASE_SECOND) ? second_needed : 1'b0;
    phase_base = (phase_q == PHASE_FIRST) ? (head.modulus ? head.src_a : head.src_b)
                                          : (head.modulus ? head.src_b : head.src_a);
    phase_target  = head.modulus ? ((phase_q == PHASE_FIRST) ? TARGET_N : TARGET_NP)
                  : ((phase_q == PHASE_FIRST) ? TARGET_B : TARGET_A);
    phase_limit = head.modulus ? ((phase_q == PHASE_FIRST) ? head.words : 7'd1) : head.words + 7'd1;
    words_left = phase_limit - {row_q, 3'b000};
    phase_last_row = (row_q == phase_rows - 4'd1);
    entry_last    = (phase_q == PHASE_EMPTY)
                 || ((phase_q == PHASE_SECOND) && phase_last_row)
                 || ((phase_q == PHASE_FIRST) && phase_last_row && !second_needed);
    for (int unsigned lane = 0; lane < ROW; lane++) begin
      rd_mask[lane] = (7'(lane) < words_left);
    end
  end

  assign rd_req  = head_valid && phase_needed && (phase_q != PHASE_EMPTY);
  assign rd_addr = phase_base + ctx_addr_t'({row_q, 3'b000});
  assign issue   = rd_req && rd_gnt;

  // entries with nothing to read still pass a marker down the pipe, so every rel keeps its own cycle
  logic skip;
  assign skip = head_valid && !phase_needed;
  assign head_pop = (issue || skip) && entry_last;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      phase_q <= PHASE_FIRST;
      row_q   <= '0;
    end else if (issue && !phase_last_row) begin
      row_q <= row_q + 4'd1;
    end else if (head_pop) begin
      phase_q <= PHASE_FIRST;
      row_q   <= '0;
    end else if (issue || skip) begin
      phase_q <= (phase_q == PHASE_FIRST) ? PHASE_SECOND : PHASE_EMPTY;
      row_q   <= '0;
    end
  end

  // READ PIPE
  assign issue_flight = '{
          valid: issue || (skip && entry_last),
          write: issue,
          target: phase_target,
          slot: head.slot,
          row: row_q,
          last: entry_last,
          tag: head.tag
      };

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned stage = 0; stage < LATENCY; stage++) flight_q[stage] <= '0;
    end else begin
      flight_q[0] <= issue_flight;
      for (int unsigned stage = 1; stage < LATENCY; stage++) flight_q[stage] <= flight_q[stage-1];
    end
  end
  assign arrive_write  = flight_q[LATENCY-1].write;
  assign arrive_target = flight_q[LATENCY-1].target;
  assign arrive_slot   = flight_q[LATENCY-1].slot;
  assign arrive_row    = flight_q[LATENCY-1].row;
  assign next_write    = flight_q[LATENCY-2].write;
  assign next_target   = flight_q[LATENCY-2].target;
  assign rel_valid     = flight_q[LATENCY-1].valid && flight_q[LATENCY-1].last;
  assign rel_tag       = flight_q[LATENCY-1].tag;

  always_comb begin
    busy = head_valid;
    for (int unsigned stage = 0; stage < LATENCY; stage++) busy = busy || flight_q[stage].valid;
  end

endmodule
