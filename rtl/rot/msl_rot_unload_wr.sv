// Result write port served into the operand window by read-modify-write of whole words
module msl_rot_unload_wr
  import msl_pkg::*;
  import msl_rot_pkg::*;
(
    input logic clk,
    input logic rst_n,

    msl_dma_wr_if.dma      wr,
    msl_rot_word_if.client window
);

  localparam int unsigned POS_BITS = 14;  // signed byte position in the window
  localparam int unsigned INDEX_BITS = POS_BITS - 3;

  typedef logic signed [POS_BITS-1:0] position_t;
  typedef logic signed [INDEX_BITS-1:0] index_t;

  typedef enum logic [2:0] {
    W_IDLE,
    W_SETUP,
    W_DATA,
    W_READ,
    W_MERGE,
    W_WRITE,
    W_RSP
  } w_state_e;

  w_state_e         state;
  logic             bad;
  axi_id_t          id;
  position_t        start;
  logic      [ 2:0] pad;
  logic      [ 2:0] shift;
  index_t           index;  // window word of part 0 of the current word
  logic      [ 6:0] words_left;
  logic             first_word;
  logic             part;
  logic      [63:0] word;
  logic      [63:0] merged;
  logic      [12:0] window_end;
  index_t           target;

  assign window_end = 13'(wr.req_addr[11:0]) + 13'(wr.req_bytes);
  assign target = index + index_t'(part);

  assign wr.req_ready = rst_n && (state == W_IDLE);
  assign wr.data_ready = rst_n && (state == W_DATA);

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= W_IDLE;
      bad        <= 1'b0;
      id         <= '0;
      start      <= '0;
      pad        <= '0;
      shift      <= '0;
      index      <= '0;
      words_left <= '0;
      first_word <= 1'b0;
      part       <= 1'b0;
      word       <= '0;
      merged     <= '0;
    end else begin
      case (state)
        W_IDLE: begin
          if (wr.req_valid) begin
            id <= wr.req_id;
            bad <= wr.req_raw || (wr.req_bytes == '0) || (wr.req_addr[63:12] != '0) ||
                (window_end > 13'(WINDOW_BYTES));
            start <= position_t'({1'b0, wr.req_addr[11:0]});
            pad <= 3'd0 - wr.req_bytes[2:0];
            words_left <= 7'((11'(wr.req_bytes) + 11'd7) >> 3);
            first_word <= 1'b1;
            state <= W_SETUP;
          end
        end

        W_SETUP: begin
          shift <= 3'(start - position_t'(pad));
          index <= index_t'((start - position_t'(pad)) >>> 3);
          state <= W_DATA;
        end

        W_DATA: begin
          if (wr.data_valid) begin
            word       <= wr.data;
            part       <= 1'b0;
            words_left <= words_left - 7'd1;
            if (bad) state <= (words_left == 7'd1) ? W_RSP : W_DATA;
            else state <= W_READ;
          end
        end

        // A part below word 0 holds only pad bytes and is skipped
        W_READ: begin
          if (target < 0) state <= W_WRITE;
          else if (window.req_ready) state <= W_MERGE;
        end

        W_MERGE: begin
          if (window.rsp_valid) begin
            merged <= merge(window.rsp_data, word, shift, part, first_word, pad);
            state  <= W_WRITE;
          end
        end

        W_WRITE: begin
          if ((target < 0) || window.req_ready) begin
            if (!part && (shift != 3'd0)) begin
              part  <= 1'b1;
              state <= W_READ;
            end else begin
              index      <= index + index_t'(1);
              first_word <= 1'b0;
              state      <= (words_left == '0) ? W_RSP : W_DATA;
            end
          end
        end

        W_RSP: begin
          if (wr.rsp_ready) state <= W_IDLE;
        end

        default: state <= W_IDLE;
      endcase
    end
  end

  // Window word with the bytes of one data word that fall in it. Data byte i,
  // counted from the most significant end, goes to lane shift + i - 8*part.
  function automatic logic [63:0] merge(input logic [63:0] old_word, input logic [63:0] data,
                                        input logic [2:0] offset, input logic upper,
                                        input logic first, input logic [2:0] pad_bytes);
    logic [63:0] result;
    int          source;
    result = old_word;
    for (int lane = 0; lane < 8; lane++) begin
      source = lane - int'(offset) + (upper ? 8 : 0);
      if ((source >= 0) && (source < 8) && !(first && (source < int'(pad_bytes)))) begin
        result[lane*8+:8] = data[(7-source)*8+:8];
      end
    end
    return result;
  endfunction

  // WINDOW PORT
  assign window.req_valid = ((state == W_READ) || (state == W_WRITE)) && (target >= 0);
  assign window.req_write = (state == W_WRITE);
  assign window.req_addr = window_word_t'(target);
  assign window.req_data = merged;

  // RESPONSE
  assign wr.rsp_valid = (state == W_RSP);
  assign wr.rsp_id = id;
  assign wr.rsp_err = bad;

  logic unused_request_fields;
  assign unused_request_fields = ^{wr.req_func, window.rsp_err};

endmodule
