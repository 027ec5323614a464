// Result rows out to the operand RAM or to the add/subtract unit
module msl_mmul_drain #(
    parameter int unsigned WORD_BITS = 64,
    parameter int unsigned SLOT_ID_BITS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // one product at a time
    input  logic                                 start_valid,
    output logic                                 start_ready,
    input  logic              [SLOT_ID_BITS-1:0] start_slot,
    input  msl_pkg::mul_cmd_t                    start_cmd,

    // result row read, data in the next cycle
    output logic                                         read_en,
    output logic [      SLOT_ID_BITS-1:0]                read_slot,
    output logic [                   3:0]                read_row,
    input  logic [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] read_data,

    // operand RAM write side
    output logic                                                       wr_req,
    output msl_pkg::ctx_addr_t                                         wr_addr,
    output logic               [msl_pkg::CTX_BANKS-1:0]                wr_mask,
    output logic               [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] wr_data,
    input  logic                                                       wr_gnt,

    // product beats toward msl_addsub
    output logic                                                      fwd_valid,
    input  logic                                                      fwd_ready,
    output msl_pkg::mul_cmd_t                                         fwd_cmd,
    output logic              [msl_pkg::CTX_BANKS-1:0][WORD_BITS-1:0] fwd_data,
    output logic              [                   3:0]                fwd_beat,
    output logic                                                      fwd_last,

    output logic                             wb_valid,
    output msl_pkg::tag_t                    wb_tag,
    output logic                             done_valid,
    output logic          [SLOT_ID_BITS-1:0] done_slot
);

  import msl_pkg::*;

  localparam int unsigned ROW = CTX_BANKS;

  typedef logic [CTX_BANKS-1:0][WORD_BITS-1:0] row_t;

  logic                        active_q;
  logic     [SLOT_ID_BITS-1:0] slot_q;
  mul_cmd_t                    cmd_q;
  logic     [             3:0] next_row_q;
  logic     [             3:0] rows;
  logic                        to_ram;
  logic                        consumed;
  logic                        out_last;
  logic                        start;
  logic                        fetch;
  logic     [             1:0] held;

  // rows read and not yet consumed: the output register, one spare and the read in flight
  logic                        out_valid_q;
  logic     [             3:0] out_row_q;
  row_t                        data_q;
  logic                        spare_valid_q;
  logic     [             3:0] spare_row_q;
  row_t                        spare_q;
  logic                        flight_q;
  logic     [             3:0] flight_row_q;

  assign rows        = 4'((cmd_q.words + 7'd8) >> 3);
  assign to_ram      = (cmd_q.op == MUL_AB);
  assign out_last    = (out_row_q == rows - 4'd1);
  assign consumed    = out_valid_q && (to_ram ? wr_gnt : fwd_ready);
  assign start_ready = !active_q || (consumed && out_last);
  assign start       = start_valid && start_ready;

  // a row is read only when the output register or the spare can take it in the next cycle
  always_comb begin
    held  = 2'(out_valid_q) + 2'(spare_valid_q) + 2'(flight_q) - 2'(consumed);
    fetch = active_q && (next_row_q != rows) && (held < 2'd2);
  end

  // the first row is read while the product is taken, which can be the cycle the last row of the
  // product before leaves
  assign read_en   = start || fetch;
  assign read_slot = start ? start_slot : slot_q;
  assign read_row  = start ? '0 : next_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active_q      <= 1'b0;
      slot_q        <= '0;
      cmd_q         <= '0;
      next_row_q    <= '0;
      out_valid_q   <= 1'b0;
      out_row_q     <= '0;
      data_q        <= '0;
      spare_valid_q <= 1'b0;
      spare_row_q   <= '0;
      spare_q       <= '0;
      flight_q      <= 1'b0;
      flight_row_q  <= '0;
      wb_valid      <= 1'b0;
      wb_tag        <= '0;
      done_valid    <= 1'b0;
      done_slot     <= '0;
    end else begin
      wb_valid   <= consumed && out_last && to_ram;
      wb_tag     <= cmd_q.tag;
      done_valid <= consumed && out_last;
      done_slot  <= slot_q;

      if (start) begin
        active_q   <= 1'b1;
        slot_q     <= start_slot;
        cmd_q      <= start_cmd;
        next_row_q <= 4'd1;
      end else begin
        if (consumed && out_last) active_q <= 1'b0;
        if (fetch) next_row_q <= next_row_q + 4'd1;
      end
      flight_q     <= read_en;
      flight_row_q <= read_row;

      // rows leave in order: output register, then spare, then the row in flight
      if (!out_valid_q || consumed) begin
        if (spare_valid_q) begin
          out_valid_q   <= 1'b1;
          out_row_q     <= spare_row_q;
          data_q        <= spare_q;
          spare_valid_q <= flight_q;
          if (flight_q) begin
            spare_row_q <= flight_row_q;
            spare_q     <= read_data;
          end
        end else begin
          out_valid_q <= flight_q;
          if (flight_q) begin
            out_row_q <= flight_row_q;
            data_q    <= read_data;
          end
        end
      end else if (flight_q) begin
        spare_valid_q <= 1'b1;
        spare_row_q   <= flight_row_q;
        spare_q       <= read_data;
      end
    end
  end

  // OUTPUTS
  always_comb begin
    logic [6:0] words_left;
    words_left = (cmd_q.words + 7'd1) - {out_row_q, 3'b000};
    for (int unsigned lane = 0; lane < ROW; lane++) begin
      wr_mask[lane] = (7'(lane) < words_left);
    end
  end

  assign wr_req    = out_valid_q && to_ram;
  assign wr_addr   = cmd_q.dst + ctx_addr_t'({out_row_q, 3'b000});
  assign wr_data   = data_q;
  assign fwd_valid = out_valid_q && !to_ram;
  assign fwd_cmd   = cmd_q;
  assign fwd_data  = data_q;
  assign fwd_beat  = out_row_q;
  assign fwd_last  = out_last;

endmodule
