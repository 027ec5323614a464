// Result unload: reads the output fields of a context and writes them through the DMA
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
    output logic                          grant_valid,
    output ctx_index_t                    grant_ctx,
    output logic                          fin_valid,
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
    output logic         [63:0] wr_data
);

  localparam int unsigned READ_LATENCY = 2;

  typedef enum logic [3:0] {
    U_IDLE,
    U_READ_FIRST,
    U_READ_SECOND,
    U_WAIT_DATA,
    U_REQ_FIRST,
    U_DATA_FIRST,
    U_REQ_SECOND,
    U_DATA_SECOND,
    U_FIN
  } u_state_e;

  typedef logic [CTX_BANKS-1:0][63:0] row_t;

  u_state_e                      state;
  ctx_index_t                    ctx;
  djob_t                         job;
  logic                          two_fields;
  words_t                        word_left;
  logic       [            32:0] second_lo;
  logic       [            31:0] second_hi;
  row_t                          row_first;
  row_t                          row_second;
  logic       [READ_LATENCY-1:0] first_pipe;
  logic       [READ_LATENCY-1:0] second_pipe;
  logic                          halted;
  ctx_index_t                    pick;
  logic                          pick_valid;
  djob_t                         pick_job;
  row_t                          engine_row;
  logic                          data_beat;
  logic                          req_shown;  // request presented, held until accepted
  logic                          zero_words;  // later words of a stopped job go out as zeros

  // PICK, LOWEST INDEX FIRST
  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    pick_job   = '0;
    for (int i = NUM_CONTEXTS - 1; i >= 0; i--) begin
      if (unload_req[i]) begin
        pick       = ctx_index_t'(i);
        pick_valid = 1'b1;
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

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= U_IDLE;
      ctx         <= '0;
      job         <= '0;
      two_fields  <= 1'b0;
      word_left   <= '0;
      second_lo   <= '0;
      second_hi   <= '0;
      first_pipe  <= '0;
      second_pipe <= '0;
      row_first   <= '0;
      row_second  <= '0;
      req_shown   <= 1'b0;
    end else begin
      req_shown   <= wr_req_valid && !wr_req_ready;
      first_pipe  <= {first_pipe[READ_LATENCY-2:0], state == U_READ_FIRST};
      second_pipe <= {second_pipe[READ_LATENCY-2:0], state == U_READ_SECOND};
      if (first_pipe[READ_LATENCY-1]) row_first <= engine_row;
      if (second_pipe[READ_LATENCY-1]) row_second <= engine_row;

      case (state)
        U_IDLE: begin
          if (pick_valid) begin
            ctx <= pick;
            job <= pick_job;
            two_fields <= (pick_job.op == OP_ECDSA_SIGN) || (pick_job.op == OP_EC_KEYGEN);
            second_lo <= {1'b0, pick_job.out_addr[31:0]} + 33'(field_bytes(pick_job.size));
            state <= U_READ_FIRST;
          end
        end
        U_READ_FIRST: begin
          second_hi <= job.out_addr[63:32] + 32'(second_lo[32]);
          state     <= two_fields ? U_READ_SECOND : U_WAIT_DATA;
        end
        U_READ_SECOND: state <= U_WAIT_DATA;
        U_WAIT_DATA: begin
          if ((first_pipe == '0) && (second_pipe == '0)) state <= U_REQ_FIRST;
        end
        U_REQ_FIRST: begin
          word_left <= size_words(job.size) - words_t'(1);
          if (wr_req_valid && wr_req_ready) state <= U_DATA_FIRST;
          else if (!wr_req_valid) state <= U_FIN;
        end
        U_DATA_FIRST: begin
          if (data_beat) begin
            word_left <= word_left - words_t'(1);
            if (word_left == '0) state <= two_fields ? U_REQ_SECOND : U_FIN;
          end
        end
        U_REQ_SECOND: begin
          word_left <= size_words(job.size) - words_t'(1);
          if (wr_req_valid && wr_req_ready) state <= U_DATA_SECOND;
          else if (!wr_req_valid) state <= U_FIN;
        end
        U_DATA_SECOND: begin
          if (data_beat) begin
            word_left <= word_left - words_t'(1);
            if (word_left == '0) state <= U_FIN;
          end
        end
        U_FIN: begin
          row_first  <= '0;
          row_second <= '0;
          state      <= U_IDLE;
        end
        default:       state <= U_IDLE;
      endcase
    end
  end

  assign grant_valid = (state == U_IDLE) && pick_valid;
  assign grant_ctx = pick;
  assign fin_valid = (state == U_FIN);
  assign active_ctx = ctx;

  // CONTEXT READ
  assign rd_valid = (state == U_READ_FIRST) || (state == U_READ_SECOND);
  assign rd_engine = ctx[CTX_INDEX_BITS-1:1];
  assign rd_ctx = ctx[0];
  assign rd_addr = (state == U_READ_SECOND) ? EC_OUT_BASE + ctx_addr_t'(EC_FIELD_STRIDE) : EC_OUT_BASE;

  // RESULT WRITES
  // Once a request is accepted its words are always sent, so the DMA never
  // waits for data. Words after a stop go out as zeros, and a word already
  // offered is held as it is until taken.
  assign wr_req_valid = ((state == U_REQ_FIRST) || (state == U_REQ_SECOND)) && (!halted || req_shown);
  assign wr_req_addr = (state == U_REQ_SECOND) ? {second_hi, second_lo[31:0]} : job.out_addr;
  assign wr_req_bytes = field_bytes(job.size);
  assign wr_req_func = job.func;
  assign wr_req_id = axi_id_t'(ctx) + axi_id_t'(1);
  assign wr_req_raw = 1'b0;
  assign issue_valid = wr_req_valid && wr_req_ready;

  logic unused_job_fields;
  assign unused_job_fields = ^{job.tag, job.op, job.key_in_slot, job.slot, job.gen, job.in_addr};

  assign wr_data_valid = (state == U_DATA_FIRST) || (state == U_DATA_SECOND);
  always_ff @(posedge clk) begin
    if (!rst_n) zero_words <= 1'b0;
    else if (!wr_data_valid || data_beat) zero_words <= halted;
  end

  always_comb begin
    if (zero_words) wr_data = '0;
    else if (state == U_DATA_SECOND) wr_data = row_second[word_left[2:0]];
    else wr_data = row_first[word_left[2:0]];
  end

endmodule
