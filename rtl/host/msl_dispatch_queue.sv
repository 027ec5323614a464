// Decoded jobs waiting in fetch order for the stager, marked when reset or tamper meets them
module msl_dispatch_queue
  import msl_pkg::*;
  import msl_dispatch_pkg::*;
#(
    parameter int unsigned DEPTH = NUM_JOBS
) (
    input logic clk,
    input logic rst_n,
    input logic tamper_rise,

    // PUSH
    input  logic  push_valid,
    output logic  push_ready,
    input  djob_t push_job,
    input  logic  push_key_load,
    input  logic  push_tamper,

    // HEAD
    output logic  head_valid,
    output djob_t head_job,
    output logic  head_key_load,
    output logic  head_dropped,
    output logic  head_tamper,
    input  logic  pop,

    // FUNCTION RESET
    input logic fn_active,
    input logic [NUM_FUNCS-1:0] fn_funcs,
    output logic fn_busy
);

  localparam int unsigned PTR_BITS = $clog2(DEPTH);

  typedef logic [PTR_BITS-1:0] ptr_t;

  djob_t             entry_job      [DEPTH];
  logic  [DEPTH-1:0] entry_used;
  logic  [DEPTH-1:0] entry_key_load;
  logic  [DEPTH-1:0] entry_dropped;
  logic  [DEPTH-1:0] entry_tamper;
  logic  [DEPTH-1:0] entry_hit;
  ptr_t              rd_ptr;
  ptr_t              wr_ptr;
  logic              push;

  assign push = push_valid && push_ready;
  assign push_ready = !entry_used[wr_ptr];

  for (genvar i = 0; i < DEPTH; i++) begin : g_hit
    assign entry_hit[i] = fn_active && fn_funcs[entry_job[i].func];
  end

  assign fn_busy = |(entry_used & ~entry_dropped & entry_hit);

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
    end else begin
      if (push) wr_ptr <= wr_ptr + ptr_t'(1);
      if (pop && head_valid) rd_ptr <= rd_ptr + ptr_t'(1);
    end
  end

  // ENTRIES
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic push_here;
    logic pop_here;
    logic push_hit;

    assign push_here = push && (wr_ptr == ptr_t'(i));
    assign pop_here  = pop && head_valid && (rd_ptr == ptr_t'(i));
    assign push_hit  = fn_active && fn_funcs[push_job.func];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_used[i]     <= 1'b0;
        entry_key_load[i] <= 1'b0;
        entry_dropped[i]  <= 1'b0;
        entry_tamper[i]   <= 1'b0;
      end else if (push_here) begin
        entry_used[i]     <= 1'b1;
        entry_key_load[i] <= push_key_load;
        entry_dropped[i]  <= push_hit;
        entry_tamper[i]   <= tamper_rise || push_tamper;
      end else if (pop_here) begin
        entry_used[i]    <= 1'b0;
        entry_dropped[i] <= 1'b0;
        entry_tamper[i]  <= 1'b0;
      end else if (entry_used[i]) begin
        if (entry_hit[i]) entry_dropped[i] <= 1'b1;
        if (tamper_rise) entry_tamper[i] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (push_here) entry_job[i] <= push_job;
    end
  end

  assign head_valid = entry_used[rd_ptr];
  assign head_job = entry_job[rd_ptr];
  assign head_key_load = entry_key_load[rd_ptr];
  assign head_dropped = entry_dropped[rd_ptr] || entry_hit[rd_ptr];
  assign head_tamper = entry_tamper[rd_ptr] || tamper_rise;

endmodule
