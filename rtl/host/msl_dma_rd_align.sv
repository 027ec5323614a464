// Read data path: turns 16-byte beats into 64-bit field words, per ID in request order
module msl_dma_rd_align
  import msl_pkg::*;
  import msl_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI READ DATA
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready,
    input  axi_id_t                     m_axi_rid,
    input  logic    [AXI_DATA_BITS-1:0] m_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [              1:0] m_axi_rresp,   // bit 1 marks SLVERR and DECERR
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        m_axi_rlast,
    output logic                        burst_done,    // a last beat was taken

    // REQUEST QUEUE HEAD
    output logic [NUM_IDS-1:0] look_ids,
    input  logic    head_valid,
    input  layout_t head_layout,
    input  logic    head_port,
    input  func_t   head_func,
    input  logic    head_void,
    output logic    pop,

    // DROPS
    input logic [NUM_PORTS-1:0] void_valid,
    input axi_id_t void_id[NUM_PORTS],
    input logic [NUM_FUNCS-1:0] kill_funcs,  // set in service, zero when none

    // WORDS TO THE OUTPUT BUFFERS
    output logic    [NUM_PORTS-1:0] out_valid,
    input  logic    [NUM_PORTS-1:0] out_ready,
    output logic    [         63:0] out_data,
    output axi_id_t                 out_id,
    output func_t                   out_func,
    output logic                    out_last,
    output logic                    out_err,
    output logic                    out_drop
);

  localparam int unsigned SPAN_BYTES = WORD_BYTES + BEAT_BYTES;

  typedef struct packed {
    logic [SPAN_BYTES*8-1:0] bytes;  // carry bytes, then the beat, in address order
    logic [3:0]              shift;
    logic                    raw;
    logic [1:0]              emit;
    logic [1:0]              last;
    logic [1:0]              err;
    axi_id_t                 id;
    logic                    port;
    func_t                   func;
    logic                    drop;
  } beat_record_t;

  typedef struct packed {
    logic [1:0][63:0] word;
    logic [1:0]       last;
    logic [1:0]       err;
    axi_id_t          id;
    logic             port;
    func_t            func;
    logic             drop;
  } pair_record_t;

  function automatic logic drop_hit(input axi_id_t id, input func_t func);
    logic hit;
    hit = func_hit(kill_funcs, func);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (void_valid[port] && (void_id[port] == id)) hit = 1'b1;
    end
    return hit;
  endfunction

  // R CAPTURE
  logic                        beat_valid;
  axi_id_t                     beat_id;
  logic    [      NUM_IDS-1:0] beat_ids;  // one-hot copy of beat_id
  logic    [AXI_DATA_BITS-1:0] beat_data;
  logic                        beat_err;
  logic                        beat_take;
  logic                        beat_record_valid;

  // The beat register takes a new beat when the beat record is free, a subset of
  // beat_take that keeps the client ready inputs off the rready output
  assign m_axi_rready = rst_n && (!beat_valid || !beat_record_valid);
  assign burst_done   = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else if (m_axi_rready) begin
      beat_valid <= m_axi_rvalid;
    end else if (beat_take) begin
      beat_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      beat_id   <= m_axi_rid;
      beat_ids  <= NUM_IDS'(1) << m_axi_rid;
      beat_data <= m_axi_rdata;
      beat_err  <= m_axi_rresp[1];
    end
  end

  // PER-ID BEAT STATE
  beats_t                           beat_index       [NUM_IDS];
  logic         [             63:0] carry            [NUM_IDS];
  logic                             carry_err        [NUM_IDS];

  logic                             first_beat;
  logic                             last_beat;
  logic         [   BEAT_BYTES-1:0] mask;
  logic         [AXI_DATA_BITS-1:0] masked;
  window_t                          window;
  logic         [              1:0] is_real;
  logic         [              1:0] is_last;
  logic                             drop_now;
  beat_record_t                     beat_next;

  beat_record_t                     beat_record;
  logic                             beat_record_load;
  logic                             beat_record_take;

  // Per-ID state is picked with the one-hot ID, which keeps the fanout of each select low
  beats_t                           index_now;
  logic         [             63:0] carry_now;
  logic                             carry_err_now;

  always_comb begin
    index_now = '0;
    carry_now = '0;
    carry_err_now = 1'b0;
    for (int id = 0; id < NUM_IDS; id++) begin
      if (beat_ids[id]) begin
        index_now = index_now | beat_index[id];
        carry_now = carry_now | carry[id];
        carry_err_now = carry_err_now | carry_err[id];
      end
    end
  end

  assign look_ids = beat_ids;
  assign first_beat = (index_now == '0);
  assign last_beat = (index_now == head_layout.beats - beats_t'(1));
  assign mask = lane_mask(first_beat, last_beat, head_layout);
  assign window = {index_now, 1'b0};
  assign drop_now = head_void || drop_hit(beat_id, head_func);

  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      masked[lane*8+:8] = mask[lane] ? beat_data[lane*8+:8] : 8'h00;
    end
    for (int half = 0; half < 2; half++) begin
      is_real[half] = window_real(window + window_t'(half), head_layout);
      is_last[half] = window_last(window + window_t'(half), head_layout);
    end
  end

  // Only the last word of a dropped request travels on, so the busy count sees it leave.
  always_comb begin
    beat_next.bytes = {masked, first_beat ? 64'h0 : carry_now};
    beat_next.shift = head_layout.shift;
    beat_next.raw = head_layout.raw;
    beat_next.emit = is_real & (drop_now ? is_last : 2'b11);
    beat_next.last = is_last;
    beat_next.err[0] = beat_err || (!first_beat && carry_err_now && (head_layout.shift != 4'd8));
    beat_next.err[1] = beat_err;
    beat_next.id = beat_id;
    beat_next.port = head_port;
    beat_next.func = head_func;
    beat_next.drop = drop_now;
  end

  assign beat_record_load = beat_valid && (beat_next.emit != 2'b00);
  // A beat waits for room even when it yields no word, which keeps the void and reset
  // inputs off the rready path
  assign beat_take = beat_valid && (!beat_record_valid || beat_record_take);
  assign pop = beat_take && last_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        beat_index[id] <= '0;
        carry_err[id]  <= 1'b0;
      end
    end else if (beat_take && head_valid) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        if (beat_ids[id]) begin
          beat_index[id] <= last_beat ? '0 : index_now + beats_t'(1);
          carry_err[id]  <= beat_err;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int id = 0; id < NUM_IDS; id++) begin
      if (beat_take && beat_ids[id]) carry[id] <= masked[AXI_DATA_BITS-1:64];
    end
  end

  // BEAT RECORD
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_record_valid <= 1'b0;
    end else if (beat_take && beat_record_load) begin
      beat_record_valid <= 1'b1;
    end else if (beat_record_take) begin
      beat_record_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && beat_record_load) begin
      beat_record <= beat_next;
    end else if (beat_record_valid) begin
      beat_record.drop <= beat_record.drop || drop_hit(beat_record.id, beat_record.func);
    end
  end

  // ROTATE
  // Window bytes sit at shift .. shift + 15 of the carry and beat, an 8-way byte select.
  pair_record_t       pair_next;
  logic               pair_valid;
  pair_record_t       pair;
  logic               pair_done;
  logic         [1:0] pending;

  always_comb begin
    logic [7:0] picked[16];
    for (int index = 0; index < 16; index++) begin
      picked[index] = 8'h00;
      for (int offset = 1; offset <= 8; offset++) begin
        if (beat_record.shift == 4'(offset)) picked[index] = beat_record.bytes[(index+offset)*8+:8];
      end
    end
    for (int half = 0; half < 2; half++) begin
      for (int position = 0; position < WORD_BYTES; position++) begin
        pair_next.word[half][position*8+:8] = beat_record.raw ? picked[half*8+position]
                                                           : picked[half*8+WORD_BYTES-1-position];
      end
    end
    pair_next.last = beat_record.last;
    pair_next.err  = beat_record.err;
    pair_next.id   = beat_record.id;
    pair_next.port = beat_record.port;
    pair_next.func = beat_record.func;
    pair_next.drop = beat_record.drop || drop_hit(beat_record.id, beat_record.func);
  end

  assign beat_record_take = beat_record_valid && (!pair_valid || pair_done);

  // SERIALIZE
  logic select_half;
  logic out_fire;

  assign select_half = !pending[0];
  assign out_data = pair.word[select_half];
  assign out_id = pair.id;
  assign out_func = pair.func;
  assign out_last = pair.last[select_half];
  assign out_err = pair.err[select_half];
  assign out_drop = pair.drop || drop_hit(pair.id, pair.func);

  always_comb begin
    out_valid = '0;
    out_valid[pair.port] = pair_valid && (pending != 2'b00);
  end

  assign out_fire  = pair_valid && (pending != 2'b00) && out_ready[pair.port];
  assign pair_done = pair_valid && ((pending == 2'b00) || (out_fire && (pending != 2'b11)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
      pending <= 2'b00;
    end else if (beat_record_take) begin
      pair_valid <= 1'b1;
      pending <= beat_record.emit;
    end else if (pair_done) begin
      pair_valid <= 1'b0;
      pending <= 2'b00;
    end else if (out_fire) begin
      pending[select_half] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_record_take) begin
      pair <= pair_next;
    end else if (pair_valid) begin
      pair.drop <= out_drop;
    end
  end

endmodule
