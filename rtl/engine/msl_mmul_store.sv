// Operand and result rows of every slot in RAM, each row with a valid bit
module msl_mmul_store
  import msl_mmul_pkg::*;
#(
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

    // loaded operand rows, of whose records the store reads only the placement
    /* verilator lint_off UNUSEDSIGNAL */
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS)::arrive_t arrive,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] arrive_data,

    // producer rows read for a copy, data in the next cycle
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS)::copy_read_t copy_read,
    output logic copy_read_ok,
    output logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] copy_data,

    // the same rows written into a consumer in the next cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS)::copy_t copy,
    /* verilator lint_on UNUSEDSIGNAL */

    // result rows from the resolve pipe, one of each parity per cycle
    input logic [                   1:0]                res_row_valid,
    input logic [      SLOT_ID_BITS-1:0]                res_row_slot,
    input logic [                   3:0]                res_row_index[2],
    input logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] res_row_data [2],

    // a_{i+1} for the quotient path, word two cycles after the request
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS)::word_read_t quot_read,
    output logic [   WORD_BITS-1:0] quot_word,

    // a_0 of every slot for the preparation passes
    output logic [WORD_BITS-1:0] a_low[SMALL_SLOTS+LARGE_SLOTS],

    // result rows toward the drain, data in the next cycle
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS)::row_read_t drain_read,
    output logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] drain_data,

    // B rows toward the lanes, data in the next cycle
    input msl_mmul_slot#(WORD_BITS, SLOT_ID_BITS)::row_read_t b_read,
    output logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] b_read_data,

    output logic scrub_busy
);

  import msl_pkg::*;
  import msl_mmul_pkg::*;

  localparam int unsigned SLOTS = SMALL_SLOTS + LARGE_SLOTS;
  localparam int unsigned ROWS = SMALL_SLOTS * ROWS_SMALL + LARGE_SLOTS * ROWS_LARGE;
  localparam int unsigned ROW_BITS = $clog2(ROWS);
  localparam int unsigned RESULT_SMALL = (ROWS_SMALL + 1) / 2;  // result rows of one parity
  localparam int unsigned RESULT_LARGE = (ROWS_LARGE + 1) / 2;
  localparam int unsigned RESULT_ROWS = SMALL_SLOTS * RESULT_SMALL + LARGE_SLOTS * RESULT_LARGE;
  localparam int unsigned RESULT_BITS = $clog2(RESULT_ROWS);

  typedef logic [CTX_BANKS-1:0][WORD_BITS-1:0] row_t;
  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [SLOT_ID_BITS-1:0] slot_t;
  typedef logic [ROW_BITS-1:0] op_row_t;
  typedef logic [RESULT_BITS-1:0] result_row_t;

  function automatic op_row_t op_base(input slot_t slot);
    return op_row_t'(slot_base(int'(slot), SMALL_SLOTS, ROWS_SMALL, ROWS_LARGE));
  endfunction

  function automatic op_row_t op_span(input slot_t slot);
    return op_row_t'(slot_span(int'(slot), SMALL_SLOTS, ROWS_SMALL, ROWS_LARGE));
  endfunction

  function automatic result_row_t result_base(input slot_t slot);
    return result_row_t'(slot_base(int'(slot), SMALL_SLOTS, RESULT_SMALL, RESULT_LARGE));
  endfunction

  function automatic result_row_t result_span(input slot_t slot);
    return result_row_t'(slot_span(int'(slot), SMALL_SLOTS, RESULT_SMALL, RESULT_LARGE));
  endfunction

  logic [2:0] scrub_parts;

  // ===========================================================================
  // LOW WORDS
  // ===========================================================================
  // a_0 of a slot's own operand, replaced by word 0 of its result once that row is resolved
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) a_low[slot] <= '0;
    end else begin
      if (arrive.a && (arrive.row == '0)) a_low[arrive.slot] <= arrive_data[0];
      if (copy.write && copy.to_a && (copy.row == '0)) a_low[copy.dst] <= copy_data[0];
      if (res_row_valid[0] && (res_row_index[0] == '0)) a_low[res_row_slot] <= res_row_data[0][0];
    end
  end

  // ===========================================================================
  // A ROWS
  // ===========================================================================
  // Loads and copies write the A rows, and the quotient path reads one word of them. A copy
  // never meets a loaded row, because it is not read while a load will arrive.
  logic          a_write;
  op_row_t       a_write_row;
  row_t          a_write_data;
  logic          quot_en_q;
  op_row_t       quot_row_q;
  logic    [2:0] quot_index_q;
  logic    [2:0] quot_word_q;
  row_t          a_read_data;

  always_comb begin
    a_write = arrive.a || (copy.write && copy.to_a);
    a_write_row = arrive.a ? op_base(arrive.slot) + op_row_t'(arrive.row) :
        op_base(copy.dst) + op_row_t'(copy.row);
    a_write_data = arrive.a ? arrive_data : copy_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      quot_en_q    <= 1'b0;
      quot_row_q   <= '0;
      quot_index_q <= '0;
      quot_word_q  <= '0;
    end else begin
      quot_en_q    <= quot_read.en;
      quot_row_q   <= op_base(quot_read.slot) + op_row_t'(quot_read.index[6:3]);
      quot_index_q <= quot_read.index[2:0];
      quot_word_q  <= quot_index_q;
    end
  end

  msl_mmul_rows #(
      .ROWS (ROWS),
      .WIDTH(CTX_BANKS * WORD_BITS)
  ) u_a_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .invalidate      (invalidate),
      .invalidate_first(op_base(invalidate_slot)),
      .invalidate_rows (op_span(invalidate_slot)),
      .rd_en           (quot_en_q),
      .rd_addr         (quot_row_q),
      .rd_data         (a_read_data),
      .wr_en           (a_write),
      .wr_addr         (a_write_row),
      .wr_data         (a_write_data),
      .scrub_busy      (scrub_parts[0])
  );

  assign quot_word = a_read_data[quot_word_q];

  // ===========================================================================
  // RESULT ROWS
  // ===========================================================================
  // Even and odd rows sit in two RAMs, so the resolve pipe can write two rows in one cycle. The
  // drain takes the read port of its parity first, and a copy waits for it. A copy of the row
  // being written takes it from the resolve pipe instead.
  logic copy_parity_q;
  logic drain_parity_q;
  row_t result_data      [2];
  logic stream_q;
  row_t stream_data_q;
  logic drain_hit;
  logic drain_hit_q;
  row_t drain_hit_data_q;

  assign copy_read_ok = !(drain_read.en && (drain_read.row[0] == copy_read.row[0]));

  // The drain can take a product in the cycle its last row is written, and that row is then taken
  // from the resolve pipe, because the RAM would return the old row.
  assign drain_hit = drain_read.en && res_row_valid[drain_read.row[0]] && (res_row_slot == drain_read.slot)
      && (res_row_index[drain_read.row[0]] == drain_read.row);

  for (genvar parity = 0; parity < 2; parity++) begin : g_result
    logic        read_en;
    result_row_t read_row;
    logic        drain_here;

    always_comb begin
      drain_here = drain_read.en && (drain_read.row[0] == 1'(parity));
      read_en = drain_here || (copy_read.en && (copy_read.row[0] == 1'(parity)));
      read_row = drain_here ? result_base(drain_read.slot) + result_row_t'(drain_read.row[3:1]) :
          result_base(copy_read.src) + result_row_t'(copy_read.row[3:1]);
    end

    msl_mmul_rows #(
        .ROWS (RESULT_ROWS),
        .WIDTH(CTX_BANKS * WORD_BITS)
    ) u_rows (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (clear),
        .invalidate      (invalidate),
        .invalidate_first(result_base(invalidate_slot)),
        .invalidate_rows (result_span(invalidate_slot)),
        .rd_en           (read_en),
        .rd_addr         (read_row),
        .rd_data         (result_data[parity]),
        .wr_en           (res_row_valid[parity]),
        .wr_addr         (result_base(res_row_slot) + result_row_t'(res_row_index[parity][3:1])),
        .wr_data         (res_row_data[parity]),
        .scrub_busy      (scrub_parts[1+parity])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      copy_parity_q    <= 1'b0;
      drain_parity_q   <= 1'b0;
      stream_q         <= 1'b0;
      stream_data_q    <= '0;
      drain_hit_q      <= 1'b0;
      drain_hit_data_q <= '0;
    end else begin
      drain_hit_q <= drain_hit;
      if (drain_hit) drain_hit_data_q <= res_row_data[drain_read.row[0]];
      stream_q <= copy_read.stream;
      if (copy_read.stream) stream_data_q <= res_row_data[copy_read.row[0]];
      if (copy_read.en) copy_parity_q <= copy_read.row[0];
      if (drain_read.en) drain_parity_q <= drain_read.row[0];
    end
  end

  assign copy_data  = stream_q ? stream_data_q : result_data[copy_parity_q];
  assign drain_data = drain_hit_q ? drain_hit_data_q : result_data[drain_parity_q];

  // ===========================================================================
  // B ROWS
  // ===========================================================================
  // B rows are written by loads and copies, and read two cycles ahead of the lanes
  logic    b_write;
  op_row_t b_write_row;
  row_t    b_write_data;
  logic    b_scrub_busy;

  always_comb begin
    b_write = arrive.b || (copy.write && copy.to_b);
    b_write_row = arrive.b ? op_base(arrive.slot) + op_row_t'(arrive.row) :
        op_base(copy.dst) + op_row_t'(copy.row);
    b_write_data = arrive.b ? arrive_data : copy_data;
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
      .rd_en           (b_read.en),
      .rd_addr         (op_base(b_read.slot) + op_row_t'(b_read.row)),
      .rd_data         (b_read_data),
      .wr_en           (b_write),
      .wr_addr         (b_write_row),
      .wr_data         (b_write_data),
      .scrub_busy      (b_scrub_busy)
  );

  assign scrub_busy = (scrub_parts != '0) || b_scrub_busy;

endmodule
