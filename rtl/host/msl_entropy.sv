// Entropy word buffer between the entropy source and the dispatcher
module msl_entropy
  import msl_pkg::*;
#(
    parameter int unsigned DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    // SOURCE
    input  logic        entropy_valid,
    output logic        entropy_ready,
    input  logic [63:0] entropy_data,

    // DISPATCHER
    msl_stream_if.source out,

    input logic tamper
);

  localparam int unsigned PTR_BITS = $clog2(DEPTH);
  localparam int unsigned CNT_BITS = $clog2(DEPTH + 1);

  logic [        63:0] words       [DEPTH];
  logic [PTR_BITS-1:0] rd_ptr;
  logic [PTR_BITS-1:0] wr_ptr;
  logic [CNT_BITS-1:0] count;
  logic                running;
  logic                tamper_in;
  logic                tamper_seen;
  logic                flush;
  logic                push;
  logic                pop;

  // The buffer is emptied and cleared in the cycle after tamper is first high. Tamper is
  // registered first because every port of a unit gets half the period, so no path may run
  // from it to entropy_ready or out.valid. Words arriving while tamper stays high are buffered
  // again, because inline-key jobs still run. The reset is synchronous, so entropy_ready is
  // gated with rst_n to keep a word from being taken in the first cycle of reset.
  assign flush = tamper_in && !tamper_seen;
  assign entropy_ready = rst_n && running && !flush && (count != CNT_BITS'(DEPTH));
  assign out.valid = running && !flush && (count != '0);
  assign out.data = words[rd_ptr];
  assign push = entropy_valid && entropy_ready;
  assign pop = out.valid && out.ready;

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      tamper_in <= 1'b0;
      tamper_seen <= 1'b0;
      rd_ptr <= '0;
      wr_ptr <= '0;
      count <= '0;
    end else begin
      running <= 1'b1;
      tamper_in <= tamper;
      tamper_seen <= tamper_in;
      if (flush) begin
        rd_ptr <= '0;
        wr_ptr <= '0;
        count  <= '0;
      end else begin
        if (push) wr_ptr <= wr_ptr + PTR_BITS'(1);
        if (pop) rd_ptr <= rd_ptr + PTR_BITS'(1);
        count <= count + CNT_BITS'(push) - CNT_BITS'(pop);
      end
    end
  end

  // STORAGE
  // A word is cleared as it leaves so that it cannot be handed out twice or read back later
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int slot = 0; slot < DEPTH; slot++) words[slot] <= '0;
    end else begin
      if (push) words[wr_ptr] <= entropy_data;
      if (pop) words[rd_ptr] <= '0;
    end
  end

endmodule
