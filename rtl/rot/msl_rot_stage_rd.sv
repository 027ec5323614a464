// Staging read port served from the operand window or, for fuse loads, from the fuse space
module msl_rot_stage_rd
  import msl_pkg::*;
  import msl_rot_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fuse_open, // the fuse loader runs, so fuse space may be read

    msl_dma_rd_if.dma      rd,
    msl_rot_word_if.client window,
    msl_rot_word_if.client fuse
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned NUM_IDS = 1 << AXI_ID_BITS;
  localparam int unsigned SRC_BITS = FUSE_SOURCE_BITS + 1;  // signed byte position
  localparam int unsigned INDEX_BITS = SRC_BITS - 3;

  typedef logic signed [SRC_BITS-1:0] position_t;
  typedef logic signed [INDEX_BITS-1:0] index_t;

  typedef struct packed {
    logic         valid;
    addr_t        addr;
    field_bytes_t bytes;
    axi_id_t      id;
    logic         raw;
  } entry_t;

  typedef enum logic [2:0] {
    R_IDLE,
    R_SETUP,
    R_RUN,
    R_BAD,
    R_DRAIN
  } r_state_e;

  typedef enum logic [1:0] {
    SRC_WINDOW,
    SRC_FUSE,
    SRC_NONE
  } source_e;

  // REQUEST QUEUE
  entry_t queue  [QUEUE_DEPTH];
  entry_t active;
  logic   pop;
  logic   killed;
  logic   push;

  assign killed = rd.void_valid && (rd.void_id == active.id);
  assign rd.req_ready = rst_n && !queue[QUEUE_DEPTH-1].valid;
  assign push = rd.req_valid && rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) queue[i] <= '0;
    end else begin
      entry_t next[QUEUE_DEPTH];
      entry_t incoming;
      logic placed;
      incoming.valid = 1'b1;
      incoming.addr = rd.req_addr;
      incoming.bytes = rd.req_bytes;
      incoming.id = rd.req_id;
      incoming.raw = rd.req_raw;

      // drop the head on pop and voided entries, then close the gaps
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        next[i] = queue[i];
        if (pop && (i == 0)) next[i].valid = 1'b0;
        if (rd.void_valid && (queue[i].id == rd.void_id)) next[i].valid = 1'b0;
      end
      if (!next[0].valid) begin
        next[0] = next[1];
        next[1].valid = 1'b0;
      end
      placed = 1'b0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (push && !placed && !next[i].valid) begin
          next[i] = incoming;
          placed  = 1'b1;
        end
      end
      for (int i = 0; i < QUEUE_DEPTH; i++) queue[i] <= next[i];
    end
  end

  // REQUEST DECODE
  logic                      in_window;
  logic                      in_fuse;
  logic [FUSE_SOURCE_BITS:0] fuse_end;
  logic [              12:0] window_end;

  assign window_end = 13'(queue[0].addr[11:0]) + 13'(queue[0].bytes);
  assign fuse_end = (FUSE_SOURCE_BITS + 1)'(queue[0].addr[FUSE_SOURCE_BITS-1:0]) +
      (FUSE_SOURCE_BITS + 1)'(queue[0].bytes);
  assign in_window = (queue[0].addr[63:12] == '0) && (window_end <= 13'(WINDOW_BYTES));
  assign in_fuse = fuse_open && (queue[0].addr[63:FUSE_SOURCE_BITS] ==
      FUSE_SPACE_BASE[63:FUSE_SOURCE_BITS]) && !fuse_end[FUSE_SOURCE_BITS];

  // SEQUENCE
  r_state_e         state;
  source_e          source;
  position_t        start;
  logic      [ 2:0] shift;
  logic      [ 2:0] pad;
  index_t           index;
  logic      [ 6:0] reads_left;
  logic      [ 6:0] words_left;
  logic             first_read;
  logic             first_word;
  logic             pending;
  logic      [63:0] hold;
  logic             hold_err;
  logic             out_valid;
  logic      [63:0] out_data;
  logic             out_last;
  logic             out_err;
  logic             issue;
  logic             issue_taken;
  logic             waiting;  // issued, not yet taken
  logic             skip_first;
  logic             skip_read;
  logic             rsp_valid;
  logic      [63:0] rsp_data;
  logic             rsp_err;
  logic             out_take;

  // A request voided in the cycle it would be taken is dropped from the queue instead
  assign pop = (state == R_IDLE) && queue[0].valid && !(rd.void_valid && (rd.void_id == queue[0].id));
  assign rsp_valid = window.rsp_valid || fuse.rsp_valid;
  assign rsp_data = window.rsp_valid ? window.rsp_data : fuse.rsp_data;
  assign rsp_err = window.rsp_valid ? window.rsp_err : fuse.rsp_err;
  assign out_take = out_valid && rd.data_ready;

  // A first word that would only feed pad bytes is not read, so no word
  // outside the field is read or can fail it
  assign skip_read = (state == R_RUN) && first_read && skip_first;

  // A request voided while it waits is still offered until taken, and its
  // word is dropped in R_DRAIN
  assign issue = ((state == R_RUN) && (reads_left != '0) && !pending && !out_valid && !skip_read)
      || ((state == R_DRAIN) && waiting);
  assign issue_taken = issue && (window.req_valid ? window.req_ready : fuse.req_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= R_IDLE;
      source     <= SRC_NONE;
      active     <= '0;
      start      <= '0;
      skip_first <= 1'b0;
      shift      <= '0;
      pad        <= '0;
      index      <= '0;
      reads_left <= '0;
      words_left <= '0;
      first_read <= 1'b0;
      first_word <= 1'b0;
      pending    <= 1'b0;
      waiting    <= 1'b0;
      hold       <= '0;
      hold_err   <= 1'b0;
      out_valid  <= 1'b0;
      out_data   <= '0;
      out_last   <= 1'b0;
      out_err    <= 1'b0;
    end else begin
      if (out_take) out_valid <= 1'b0;
      if (rsp_valid) pending <= 1'b0;
      if (issue_taken) pending <= 1'b1;
      waiting <= issue && !issue_taken;

      case (state)
        // Words of the last request are cleared, so key material from the fuse
        // space does not stay in the adapter
        R_IDLE: begin
          hold     <= '0;
          out_data <= '0;
          if (pop) begin
            active     <= queue[0];
            pad        <= 3'd0 - queue[0].bytes[2:0];
            words_left <= 7'((11'(queue[0].bytes) + 11'd7) >> 3);
            first_word <= 1'b1;
            first_read <= 1'b1;
            if (queue[0].raw || (queue[0].bytes == '0)) source <= SRC_NONE;
            else if (in_window) source <= SRC_WINDOW;
            else if (in_fuse) source <= SRC_FUSE;
            else source <= SRC_NONE;
            start <= position_t'({1'b0, queue[0].addr[FUSE_SOURCE_BITS-1:0]});
            if (queue[0].addr[63:12] == '0) start <= position_t'({1'b0, queue[0].addr[11:0]});
            state <= R_SETUP;
          end
        end

        R_SETUP: begin
          shift      <= 3'(start - position_t'(pad));
          index      <= index_t'((start - position_t'(pad)) >>> 3);
          reads_left <= words_left + 7'(((start[2:0] - pad) != 3'd0));
          skip_first <= (start[2:0] < pad);
          if (killed) state <= R_IDLE;
          else state <= (source == SRC_NONE) ? R_BAD : R_RUN;
        end

        R_RUN: begin
          if (killed) begin
            out_valid <= 1'b0;
            state     <= R_DRAIN;
          end else begin
            if (skip_read) begin
              hold       <= '0;
              hold_err   <= 1'b0;
              first_read <= 1'b0;
              index      <= index + index_t'(1);
              reads_left <= reads_left - 7'd1;
            end
            if (issue_taken) begin
              index      <= index + index_t'(1);
              reads_left <= reads_left - 7'd1;
            end
            if (rsp_valid) begin
              first_read <= 1'b0;
              hold       <= rsp_data;
              hold_err   <= rsp_err;
              if (!(first_read && (shift != 3'd0))) begin
                out_valid  <= 1'b1;
                out_data   <= compose(hold, rsp_data, shift, first_word, pad);
                out_err    <= rsp_err || ((shift != 3'd0) && hold_err);
                out_last   <= (words_left == 7'd1);
                words_left <= words_left - 7'd1;
                first_word <= 1'b0;
              end
            end
            if (out_take && out_last) state <= R_IDLE;
          end
        end

        R_BAD: begin
          if (killed) begin
            out_valid <= 1'b0;
            state     <= R_IDLE;
          end else if (!out_valid || out_take) begin
            if (out_take && out_last) begin
              state <= R_IDLE;
            end else begin
              out_valid  <= 1'b1;
              out_data   <= '0;
              out_err    <= 1'b1;
              out_last   <= (words_left == 7'd1);
              words_left <= words_left - 7'd1;
            end
          end
        end

        R_DRAIN: begin
          if (!waiting && (!pending || rsp_valid)) state <= R_IDLE;
        end

        default: state <= R_IDLE;
      endcase
    end
  end

  // Output word from the held and the new source word: byte i counted from
  // the most significant end is source byte shift + i, and the pad bytes in
  // front of a field are zero.
  function automatic logic [63:0] compose(input logic [63:0] older, input logic [63:0] newer,
                                          input logic [2:0] offset, input logic first,
                                          input logic [2:0] pad_bytes);
    logic [127:0] joined;
    logic [  7:0] picked;
    logic [ 63:0] result;
    joined = (offset == 3'd0) ? {64'h0, newer} : {newer, older};
    for (int i = 0; i < 8; i++) begin
      picked = joined[(32'(offset)+i)*8+:8];
      if (first && (3'(i) < pad_bytes)) picked = 8'h00;
      result[(7-i)*8+:8] = picked;
    end
    return result;
  endfunction

  // SOURCE PORTS
  assign window.req_valid = issue && (source == SRC_WINDOW);
  assign window.req_write = 1'b0;
  assign window.req_addr = window_word_t'(index);
  assign window.req_data = '0;
  assign fuse.req_valid = issue && (source == SRC_FUSE);
  assign fuse.req_write = 1'b0;
  assign fuse.req_addr = fuse_addr_t'(index);
  assign fuse.req_data = '0;

  // DATA
  assign rd.data_valid = out_valid;
  assign rd.data = out_data;
  assign rd.data_id = active.id;
  assign rd.data_last = out_last;
  assign rd.data_err = out_err;

  always_comb begin
    rd.id_busy = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (queue[i].valid) rd.id_busy[queue[i].id] = 1'b1;
    end
    if (state != R_IDLE) rd.id_busy[active.id] = 1'b1;
  end

  logic unused_request_fields;
  assign unused_request_fields = ^{rd.req_func, active.valid, active.addr, active.bytes,
      active.raw, start, NUM_IDS};

endmodule
