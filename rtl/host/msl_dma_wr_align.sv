// Write data path: packs 64-bit client words into 16-byte beats with byte strobes
module msl_dma_wr_align
  import msl_pkg::*;
  import msl_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ISSUED BURSTS
    input  logic       burst_valid,
    output logic       burst_ready,
    input  layout_t    burst_layout,
    input  logic       burst_port,
    input  func_t      burst_func,
    input  burst_len_t burst_len,
    input  logic       burst_first,

    // CLIENT WORDS
    input  logic [NUM_PORTS-1:0] data_valid,
    output logic [NUM_PORTS-1:0] data_ready,
    input  logic [         63:0] data      [NUM_PORTS],

    // FUNCTION RESET
    input logic [NUM_FUNCS-1:0] kill_funcs,  // set in service, zero when none
    input logic [NUM_FUNCS-1:0] kill_flr,    // FLR functions of that set

    // AXI WRITE DATA
    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,
    output logic [AXI_DATA_BITS-1:0] m_axi_wdata,
    output logic [AXI_STRB_BITS-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast
);

  localparam int unsigned FORMED_BYTES = 3 * WORD_BYTES;

  // CURRENT BURST
  logic              record_valid;
  layout_t           layout;
  logic              port;
  func_t             func;
  burst_len_t        len;
  burst_len_t        beat_in_burst;
  beats_t            beat_index;
  logic              zero;

  logic       [63:0] window_word   [3];
  logic       [ 2:0] filled;
  logic       [ 2:0] need;
  logic       [ 1:0] fill_slot;
  logic              fill_open;
  logic              fill_zero;
  logic              fill_word;
  logic              fire;
  logic              last_in_burst;

  logic              formed_valid;
  logic              formed_take;

  // The words of a burst of a reset function are taken even though its beats
  // go out with zero strobes, because the client sends them whatever happens
  // and the next burst of that port must not pick them up. A completion write
  // already begun is zeroed by an FLR only, because a disabled function keeps
  // its ring and the completion's CQ slot is already taken.
  function automatic logic strobes_off(input logic burst_port_of, input func_t burst_func_of);
    return func_hit((burst_port_of == PORT_QM) ? kill_flr : kill_funcs, burst_func_of);
  endfunction

  assign zero = strobes_off(port, func);
  assign burst_ready = !record_valid;
  assign last_in_burst = (beat_in_burst == len - burst_len_t'(1));

  always_comb begin
    for (int slot = 0; slot < 3; slot++) begin
      need[slot] = window_real(window_t'({beat_index, 1'b0}) + window_t'(slot), layout);
    end
    fill_open = (filled != 3'b111);
    fill_slot = !filled[0] ? 2'd0 : (!filled[1] ? 2'd1 : 2'd2);
    fill_zero = record_valid && fill_open && !need[fill_slot];
    data_ready = '0;
    data_ready[port] = record_valid && fill_open && need[fill_slot];
    fill_word = data_ready[port] && data_valid[port];
  end

  assign fire = record_valid && !fill_open && (!formed_valid || formed_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
      filled <= 3'b000;
      beat_index <= '0;
      beat_in_burst <= '0;
    end else if (burst_valid && burst_ready) begin
      record_valid  <= 1'b1;
      beat_in_burst <= '0;
      if (burst_first) begin
        filled <= 3'b000;
        beat_index <= '0;
      end
    end else if (fire) begin
      filled <= 3'b001;
      beat_index <= beat_index + beats_t'(1);
      beat_in_burst <= beat_in_burst + burst_len_t'(1);
      if (last_in_burst) record_valid <= 1'b0;
    end else if (fill_zero || fill_word) begin
      filled[fill_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_valid && burst_ready) begin
      layout <= burst_layout;
      port <= burst_port;
      func <= burst_func;
      len <= burst_len;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      window_word[0] <= window_word[2];
    end else if (fill_zero || fill_word) begin
      window_word[fill_slot] <= fill_zero ? 64'h0 : data[port];
    end
  end

  // BEAT RECORD
  logic  [FORMED_BYTES*8-1:0] formed_bytes;
  logic  [               3:0] formed_shift;
  logic  [ AXI_STRB_BITS-1:0] formed_strb;
  logic                       formed_last;
  func_t                      formed_func;
  logic                       formed_port;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      formed_valid <= 1'b0;
    end else if (fire) begin
      formed_valid <= 1'b1;
    end else if (formed_take) begin
      formed_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      for (int slot = 0; slot < 3; slot++) begin
        for (int position = 0; position < WORD_BYTES; position++) begin
          formed_bytes[(slot*WORD_BYTES+position)*8+:8] <=
              layout.raw ? window_word[slot][position*8+:8]
                      : window_word[slot][(WORD_BYTES-1-position)*8+:8];
        end
      end
      formed_shift <= layout.shift;
      formed_strb <= zero ? '0 : lane_mask(
          beat_index == '0, beat_index == layout.beats - beats_t'(1), layout
      );
      formed_last <= last_in_burst;
      formed_func <= func;
      formed_port <= port;
    end
  end

  // W CHANNEL
  // Beat lane i holds byte 8 - shift + i of the three windows.
  logic [AXI_DATA_BITS-1:0] beat_data;
  logic [AXI_STRB_BITS-1:0] beat_strb;

  always_comb begin
    beat_strb = strobes_off(formed_port, formed_func) ? '0 : formed_strb;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      beat_data[lane*8+:8] = 8'h00;
      for (int offset = 0; offset < 8; offset++) begin
        if (formed_shift == 4'(8 - offset)) beat_data[lane*8+:8] = formed_bytes[(lane+offset)*8+:8];
      end
      if (!beat_strb[lane]) beat_data[lane*8+:8] = 8'h00;
    end
  end

  logic w_pending;

  // The reset is synchronous, so the flop still holds a beat in the first cycle of rst_n low
  assign m_axi_wvalid = rst_n && w_pending;
  assign formed_take  = formed_valid && (!w_pending || m_axi_wready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_pending <= 1'b0;
    end else if (formed_take) begin
      w_pending <= 1'b1;
    end else if (m_axi_wready) begin
      w_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (formed_take) begin
      m_axi_wdata <= beat_data;
      m_axi_wstrb <= beat_strb;
      m_axi_wlast <= formed_last;
    end
  end

endmodule
