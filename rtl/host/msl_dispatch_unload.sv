// Result unload: reads the output fields of a context and writes them through the DMA or into a key slot
module msl_dispatch_unload
  import msl_pkg::*;
  import msl_dispatch_pkg::*;
#(
    parameter  int unsigned NUM_ENGINES  = MAX_ENGINES,
    localparam int unsigned NUM_CONTEXTS = NUM_ENGINES * NUM_CTX
) (
    input logic clk,
    input logic rst_n,

    // CONTEXTS
    input  logic       [NUM_CONTEXTS-1:0] unload_req,
    input  djob_t                         ctx_job    [NUM_CONTEXTS],
    input  logic       [NUM_CONTEXTS-1:0] ctx_halted,
    input  logic       [NUM_CONTEXTS-1:0] ctx_close,
    output logic                          grant_valid,
    output ctx_index_t                    grant_ctx,
    output logic                          fin_valid,
    output logic                          fin_revoked,
    output logic                          issue_valid,
    output ctx_index_t                    active_ctx,

    // CONTEXT READ
    output logic                                             rd_valid,
    output engine_t                                          rd_engine,
    output logic                                             rd_ctx,
    output ctx_addr_t                                        rd_addr,
    input  logic      [NUM_ENGINES-1:0][CTX_BANKS-1:0][63:0] rd_data,

    // RESULT WRITES
    output logic                wr_req_valid,
    input  logic                wr_req_ready,
    output addr_t               wr_req_addr,
    output field_bytes_t        wr_req_bytes,
    output func_t               wr_req_func,
    output axi_id_t             wr_req_id,
    output logic                wr_req_raw,
    output logic                wr_data_valid,
    input  logic                wr_data_ready,
    output logic         [63:0] wr_data,

    // SLOT WRITE
    output logic         ld_req,
    input  logic         ld_own,
    output logic         ld_valid,
    input  logic         ld_ready,
    output slot_t        ld_slot,
    output logic  [ 8:0] ld_word,
    output logic  [63:0] ld_data,
    output gen_t         ld_gen,
    output logic         ld_commit,
    output logic         ld_cancel,
    input  logic         ld_done,
    input  logic         ld_revoked
);

  localparam int unsigned READ_LATENCY = 2;

  typedef enum logic [3:0] {
    U_IDLE,
    U_FIELD,
    U_REQ,
    U_DATA,
    U_FIN,
    U_SLOT_OWN,
    U_SLOT_DATA,
    U_SLOT_CANCEL,
    U_SLOT_WAIT
  } u_state_e;

  typedef logic [CTX_BANKS-1:0][63:0] row_t;

  u_state_e                      state;
  ctx_index_t                    ctx;
  djob_t                         job;
  logic       [             1:0] fields;
  logic                          field;  // result field being written
  logic                          little;
  ctx_addr_t                     base;
  words_t                        words;
  words_t                        word_left;
  words_t                        word_index;
  logic                          row_end;
  logic       [            32:0] second_lo;
  logic       [            31:0] second_hi;
  logic                          halted;
  ctx_index_t                    pick;
  logic                          pick_valid;
  logic                          pick_close;
  djob_t                         pick_job;
  row_t                          engine_row;
  logic                          data_beat;
  logic                          req_shown;  // request presented, held until accepted
  logic                          zero_words;  // later words of a stopped job go out as zeros

  // SLOT WRITE
  logic                          slot_mode;
  logic                          closing;  // cancel the reservation, copy nothing
  logic                          revoked;
  logic       [             8:0] slot_word;
  logic       [             8:0] slot_last;
  logic       [             5:0] next_row;
  slot_row_t                     next_place;
  ctx_addr_t                     slot_addr;
  logic                          slot_tail;
  logic                          ld_beat;
  logic                          send_beat;
  logic                          send_row_end;

  // ROW PREFETCH
  // Rows are read ahead into two buffers, so a field of several rows streams
  // without gaps once its request is accepted.
  row_t                          buffer                                                      [2];
  logic       [             1:0] buffer_full;
  logic       [             1:0] slots_used;
  logic                          read_slot;
  logic                          send_slot;
  logic       [             5:0] rows_left;
  logic       [             5:0] read_row;
  logic       [READ_LATENCY-1:0] pipe_valid;
  logic       [READ_LATENCY-1:0] pipe_slot;
  logic       [READ_LATENCY-1:0] pipe_tail;
  row_t                          fetched_row;
  logic                          read_issue;
  logic                          row_free;
  logic       [            63:0] word_out;
  logic       [            63:0] word_swapped;

  // PICK, LOWEST INDEX FIRST
  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    pick_close = 1'b0;
    pick_job   = '0;
    for (int i = NUM_CONTEXTS - 1; i >= 0; i--) begin
      if (unload_req[i]) begin
        pick       = ctx_index_t'(i);
        pick_valid = 1'b1;
        pick_close = ctx_close[i];
        pick_job   = ctx_job[i];
      end
    end
  end

  // Selected by compare, because the index is wider than the built arrays
  always_comb begin
    halted = 1'b0;
    engine_row = '0;
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      if (ctx == ctx_index_t'(i)) halted = ctx_halted[i];
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (ctx[CTX_INDEX_BITS-1:1] == engine_t'(e)) engine_row = rd_data[e];
    end
  end
  assign data_beat = wr_data_valid && wr_data_ready;

  // Big-endian fields go out most significant word first, the X25519 result
  // least significant first with its bytes swapped.
  assign word_index = little ? (words - words_t'(1) - word_left) : word_left;
  assign row_end = little ? ((word_index[2:0] == 3'd7) || (word_left == '0)) : (word_index[2:0] == 3'd0);
  assign ld_beat = ld_valid && ld_ready;
  assign send_beat = slot_mode ? (ld_beat && !ld_cancel) : data_beat;
  assign send_row_end = slot_mode ? (slot_word[2:0] == 3'd7) : row_end;
  assign row_free = send_beat && send_row_end;
  assign read_issue = ((state == U_REQ) || (state == U_DATA) || (state == U_SLOT_DATA)) && !halted
      && (rows_left != '0) && (slots_used != 2'd2);

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= U_IDLE;
      ctx       <= '0;
      job       <= '0;
      fields    <= '0;
      field     <= 1'b0;
      little    <= 1'b0;
      base      <= '0;
      words     <= '0;
      word_left <= '0;
      second_lo <= '0;
      second_hi <= '0;
      req_shown <= 1'b0;
      rows_left <= '0;
      read_row  <= '0;
      slot_mode <= 1'b0;
      closing   <= 1'b0;
      revoked   <= 1'b0;
      slot_word <= '0;
      slot_last <= '0;
      next_row  <= '0;
      slot_addr <= '0;
      slot_tail <= 1'b0;
    end else begin
      req_shown <= wr_req_valid && !wr_req_ready;
      if (read_issue) begin
        rows_left <= rows_left - 6'd1;
        read_row  <= little ? read_row + 6'd1 : read_row - 6'd1;
        next_row  <= next_row + 6'd1;
        slot_addr <= next_place.addr;
        slot_tail <= next_place.tail;
      end
      if (send_beat && slot_mode) slot_word <= slot_word + 9'd1;

      case (state)
        U_IDLE: begin
          revoked   <= 1'b0;
          slot_word <= '0;
          if (pick_valid) begin
            ctx       <= pick;
            job       <= pick_job;
            fields    <= result_count(pick_job.op);
            field     <= 1'b0;
            little    <= (pick_job.op == OP_X25519);
            base      <= result_base(pick_job.op);
            words     <= size_words(pick_job.size);
            second_lo <= {1'b0, pick_job.out_addr[31:0]} + 33'(field_bytes(pick_job.size));
            slot_mode <= (pick_job.op == OP_KEY_LOAD);
            closing   <= pick_close;
            rows_left <= slot_rows(pick_job.size);
            read_row  <= '0;
            next_row  <= 6'd1;
            slot_addr <= RSA_P_BASE;
            slot_tail <= 1'b0;
            slot_last <= {slot_rows(pick_job.size), 3'd0} - 9'd1;
            if (pick_job.op == OP_KEY_LOAD) state <= U_SLOT_OWN;
            else state <= (result_count(pick_job.op) == '0) ? U_FIN : U_FIELD;
          end
        end
        U_FIELD: begin
          second_hi <= job.out_addr[63:32] + 32'(second_lo[32]);
          word_left <= words - words_t'(1);
          rows_left <= 6'((words + words_t'(7)) >> 3);
          read_row  <= little ? 6'd0 : 6'((words - words_t'(1)) >> 3);
          state     <= U_REQ;
        end
        U_REQ: begin
          if (wr_req_valid && wr_req_ready) state <= U_DATA;
          else if (!wr_req_valid) state <= U_FIN;
        end
        U_DATA: begin
          if (data_beat) begin
            word_left <= word_left - words_t'(1);
            if (word_left == '0) begin
              if (!field && (fields == 2'd2)) begin
                field <= 1'b1;
                state <= U_FIELD;
              end else begin
                state <= U_FIN;
              end
            end
          end
        end
        U_FIN: begin
          if (pipe_valid == '0) state <= U_IDLE;
        end

        // The last word carries the commit. A stop before it is taken turns
        // the load into a cancel, so a dropped or tampered job never leaves
        // a valid slot.
        U_SLOT_OWN: begin
          if (ld_own) state <= (closing || halted) ? U_SLOT_CANCEL : U_SLOT_DATA;
        end
        U_SLOT_DATA: begin
          if (ld_beat && ld_commit) state <= U_SLOT_WAIT;
          else if (halted) state <= U_SLOT_CANCEL;
        end
        U_SLOT_CANCEL: begin
          if (ld_beat) state <= U_SLOT_WAIT;
        end
        U_SLOT_WAIT: begin
          if (ld_done) begin
            revoked <= ld_revoked;
            state   <= U_FIN;
          end
        end
        default: state <= U_IDLE;
      endcase
    end
  end

  // PREFETCH BUFFERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid  <= '0;
      pipe_slot   <= '0;
      pipe_tail   <= '0;
      buffer_full <= '0;
      slots_used  <= '0;
      read_slot   <= 1'b0;
      send_slot   <= 1'b0;
      buffer[0]   <= '0;
      buffer[1]   <= '0;
    end else begin
      pipe_valid <= {pipe_valid[READ_LATENCY-2:0], read_issue};
      pipe_slot  <= {pipe_slot[READ_LATENCY-2:0], read_slot};
      pipe_tail  <= {pipe_tail[READ_LATENCY-2:0], slot_mode && slot_tail};
      if (read_issue) read_slot <= !read_slot;
      slots_used <= slots_used + 2'(read_issue) - 2'(row_free && !zero_words);
      if (row_free && !zero_words) begin
        buffer_full[send_slot] <= 1'b0;
        send_slot <= !send_slot;
      end
      if (pipe_valid[READ_LATENCY-1]) begin
        buffer[pipe_slot[READ_LATENCY-1]] <= fetched_row;
        buffer_full[pipe_slot[READ_LATENCY-1]] <= 1'b1;
      end

      // Result words are not left in the buffers after a job
      if ((state == U_FIN) && (pipe_valid == '0)) begin
        buffer_full <= '0;
        slots_used  <= '0;
        read_slot   <= 1'b0;
        send_slot   <= 1'b0;
        buffer[0]   <= '0;
        buffer[1]   <= '0;
      end
    end
  end

  assign grant_valid = (state == U_IDLE) && pick_valid;
  assign grant_ctx = pick;
  assign fin_valid = (state == U_FIN) && (pipe_valid == '0);
  assign fin_revoked = revoked;
  assign active_ctx = ctx;

  // CONTEXT READ
  assign rd_valid = read_issue;
  assign rd_engine = ctx[CTX_INDEX_BITS-1:1];
  assign rd_ctx = ctx[0];
  assign rd_addr = slot_mode ? slot_addr :
      base + (field ? ctx_addr_t'(EC_FIELD_STRIDE) : '0) + ctx_addr_t'({read_row, 3'd0});

  // RESULT WRITES
  // Once a request is accepted its words are always sent. Words after a stop
  // go out as zeros, and a word already offered is held as it is until taken.
  assign wr_req_valid = (state == U_REQ) && (!halted || req_shown);
  assign wr_req_addr = field ? {second_hi, second_lo[31:0]} : job.out_addr;
  assign wr_req_bytes = field_bytes(job.size);
  assign wr_req_func = job.func;
  assign wr_req_id = axi_id_t'(ctx) + axi_id_t'(1);
  assign wr_req_raw = 1'b0;
  assign issue_valid = wr_req_valid && wr_req_ready;

  logic unused_job_fields;
  assign unused_job_fields = ^{job.tag, job.op, job.key_in_slot, job.in_addr, word_index[6:3],
      next_place.modulus, next_place.bound_row};

  assign wr_data_valid = (state == U_DATA) && (zero_words || buffer_full[send_slot]);
  always_ff @(posedge clk) begin
    if (!rst_n) zero_words <= 1'b0;
    else if (!wr_data_valid || data_beat) zero_words <= halted;
  end

  always_comb begin
    word_out = buffer[send_slot][word_index[2:0]];
    for (int b = 0; b < 8; b++) word_swapped[8*b+:8] = word_out[8*(7-b)+:8];
    if (zero_words) wr_data = '0;
    else if (little) wr_data = word_swapped;
    else wr_data = word_out;
  end

  // SLOT WRITE
  // Slot rows are read in order from their places in the RSA context map.
  // The last row holds e and the three n' values, which sit at words 144
  // and 148 to 150 of the context, so it is packed on the way in.
  assign next_place = rsa_slot_row(job.size, next_row);

  always_comb begin
    fetched_row = engine_row;
    if (pipe_tail[READ_LATENCY-1])
      fetched_row = {
        64'd0, 64'd0, 64'd0, 64'd0, engine_row[6], engine_row[5], engine_row[4], engine_row[0]
      };
  end

  assign ld_req = (state == U_SLOT_OWN) || (state == U_SLOT_DATA) || (state == U_SLOT_CANCEL)
      || (state == U_SLOT_WAIT);
  assign ld_valid = ((state == U_SLOT_DATA) && buffer_full[send_slot]) || (state == U_SLOT_CANCEL);
  assign ld_slot = job.slot;
  assign ld_gen = job.gen;
  assign ld_word = (state == U_SLOT_CANCEL) ? '0 : slot_word;
  assign ld_data = (state == U_SLOT_CANCEL) ? '0 : buffer[send_slot][slot_word[2:0]];
  assign ld_commit = (state == U_SLOT_DATA) && (slot_word == slot_last);
  assign ld_cancel = (state == U_SLOT_CANCEL);

endmodule
