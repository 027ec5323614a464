// Operand and result rows of every slot: A and result rows in flops, B rows in RAM
module msl_mmul_store #(
    parameter int unsigned WORD_BITS    = 64,
    parameter int unsigned SMALL_SLOTS  = 12,
    parameter int unsigned LARGE_SLOTS  = 2,
    parameter int unsigned SLOT_ID_BITS = 4,
    parameter int unsigned ROWS_SMALL   = 3,   // rows of a small slot
    parameter int unsigned ROWS_LARGE   = 9
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // rows of a newly allocated slot
    input logic                    invalidate,
    input logic [SLOT_ID_BITS-1:0] invalidate_slot,

    // loaded operand rows
    input logic                                         arrive_a,
    input logic                                         arrive_b,
    input logic [      SLOT_ID_BITS-1:0]                arrive_slot,
    input logic [                   3:0]                arrive_row,
    input logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] arrive_data,

    // producer rows copied into a consumer, read in the same cycle
    input  logic                                         copy_write,
    input  logic                                         copy_to_a,
    input  logic                                         copy_to_b,
    input  logic [      SLOT_ID_BITS-1:0]                copy_dst,
    input  logic [      SLOT_ID_BITS-1:0]                copy_src,
    input  logic [                   3:0]                copy_row,
    output logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] copy_data,

    // result rows from the resolve pipe
    input logic [                   1:0]                res_row_valid,
    input logic [      SLOT_ID_BITS-1:0]                res_row_slot,
    input logic [                   3:0]                res_row_index[2],
    input logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] res_row_data [2],

    // a_{i+1} for the quotient path, in the same cycle
    input  logic [SLOT_ID_BITS-1:0] quot_slot,
    input  logic [             6:0] quot_index,
    output logic [   WORD_BITS-1:0] quot_word,

    // a_0 of every slot for the preparation passes
    output logic [WORD_BITS-1:0] a_low[SMALL_SLOTS+LARGE_SLOTS],

    // result rows toward the drain, in the same cycle
    input  logic [      SLOT_ID_BITS-1:0]                drain_slot,
    input  logic [                   3:0]                drain_row,
    output logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] drain_data,

    // B rows toward the lanes, data in the next cycle
    input  logic                                         b_read_en,
    input  logic [      SLOT_ID_BITS-1:0]                b_read_slot,
    input  logic [                   3:0]                b_read_row,
    output logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] b_read_data,

    output logic scrub_busy
);

  import msl_pkg::*;
  import msl_mmul_pkg::*;

  localparam int unsigned SLOTS = SMALL_SLOTS + LARGE_SLOTS;
  localparam int unsigned ROWS = SMALL_SLOTS * ROWS_SMALL + LARGE_SLOTS * ROWS_LARGE;
  localparam int unsigned ROW_BITS = $clog2(ROWS);

  typedef logic [CTX_BANKS-1:0][WORD_BITS-1:0] row_t;
  typedef logic [SLOT_ID_BITS-1:0] slot_t;
  typedef logic [ROW_BITS-1:0] op_row_t;

  function automatic op_row_t op_base(input slot_t slot);
    return op_row_t'(slot_base(int'(slot), SMALL_SLOTS, ROWS_SMALL, ROWS_LARGE));
  endfunction

  function automatic op_row_t op_span(input slot_t slot);
    return op_row_t'(slot_span(int'(slot), SMALL_SLOTS, ROWS_SMALL, ROWS_LARGE));
  endfunction

  row_t op_a_q[ROWS];

  // ===========================================================================
  // A AND RESULT ROWS
  // ===========================================================================
  // the four writers never meet on a row: each serves a slot in a different state
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        op_a_q[row] <= '0;
      end
    end else begin
      if (arrive_a) op_a_q[op_base(arrive_slot)+op_row_t'(arrive_row)] <= arrive_data;
      if (copy_write && copy_to_a) op_a_q[op_base(copy_dst)+op_row_t'(copy_row)] <= copy_data;
      for (int unsigned half = 0; half < 2; half++) begin
        if (res_row_valid[half]) begin
          op_a_q[op_base(res_row_slot)+op_row_t'(res_row_index[half])] <= res_row_data[half];
        end
      end
    end
  end

  always_comb begin
    copy_data  = op_a_q[op_base(copy_src)+op_row_t'(copy_row)];
    quot_word  = op_a_q[op_base(quot_slot)+op_row_t'(quot_index[6:3])][quot_index[2:0]];
    drain_data = op_a_q[op_base(drain_slot)+op_row_t'(drain_row)];
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      a_low[slot] = op_a_q[op_base(slot_t'(slot))][0];
    end
  end

  // ===========================================================================
  // B ROWS
  // ===========================================================================
  // B rows are written by loads and copies, and read two cycles ahead of the lanes. A copy that
  // meets a loaded row waits a cycle, because the loaded row cannot.
  logic    b_write;
  op_row_t b_write_row;
  row_t    b_write_data;

  always_comb begin
    b_write = arrive_b || (copy_write && copy_to_b);
    b_write_row = arrive_b ? op_base(arrive_slot) + op_row_t'(arrive_row) :
        op_base(copy_dst) + op_row_t'(copy_row);
    b_write_data = arrive_b ? arrive_data : copy_data;
  end

  msl_mmul_rows #(
      .ROWS (ROWS),
      .WIDTH(CTX_BANKS * WORD_BITS)
  ) u_b_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .invalidate      (invalidate),
      .invalidate_first(op_base(invalidate_slot)),
      .invalidate_rows (op_span(invalidate_slot)),
      .rd_en           (b_read_en),
      .rd_addr         (op_base(b_read_slot) + op_row_t'(b_read_row)),
      .rd_data         (b_read_data),
      .wr_en           (b_write),
      .wr_addr         (b_write_row),
      .wr_data         (b_write_data),
      .scrub_busy      (scrub_busy)
  );

endmodule
