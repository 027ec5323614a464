// Descriptor fetch and hand-over of decoded jobs to the dispatcher
module msl_qm_fetch
  import msl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ENTRIES WAITING FOR A FETCH
    input  logic queued_valid,
    output logic queued_ready,
    input  job_t queued_entry,

    // ENTRY FIELDS AND RING BASES
    input queue_t                   entry_queue  [  NUM_JOBS],
    input func_t                    entry_func   [  NUM_JOBS],
    input ring_idx_t                entry_slot   [  NUM_JOBS],
    input logic      [NUM_JOBS-1:0] entry_dropped,
    input logic      [NUM_JOBS-1:0] entry_tamper,
    input addr_t                    sq_base      [NUM_QUEUES],

    // TABLE EVENTS
    output logic        fetch_skip_valid,
    output logic        fetch_start_valid,
    output logic        fetch_end_valid,
    output job_t        fetch_entry,
    output logic        fetch_end_error,
    output logic [31:0] fetch_end_tag,
    output logic        dispatch_valid,
    output job_t        dispatch_entry,

    // FUNCTION RESET
    input logic [NUM_FUNCS-1:0] reset_funcs,  // functions of the set in service
    input logic                 drop_valid,

    // DESCRIPTOR READ
    msl_dma_rd_if.client desc_rd,

    // JOB TO THE DISPATCHER
    output logic   job_valid,
    input  logic   job_ready,
    output job_t   job_tag,
    output queue_t job_queue,
    output func_t  job_func,
    output desc_t  job_desc
);

  localparam int unsigned DESC_WORDS = DESC_BYTES / 8;

  // Voided data may stop short, so a dropped fetch also ends when the ID drains. The wait
  // covers the cycles the DMA needs to show the accepted request as busy.
  localparam logic [1:0] DRAIN_WAIT = 2'd2;

  typedef enum logic [2:0] {
    F_IDLE,
    F_ADDR_LOW,
    F_ADDR_HIGH,
    F_REQUEST,
    F_DATA
  } fetch_state_e;

  fetch_state_e                 state;
  job_t                         entry;
  queue_t                       queue;
  func_t                        func;
  ring_idx_t                    slot;
  logic         [         17:6] addr_low;
  logic                         addr_carry;
  logic         [        63:18] base_high;
  logic         [          2:0] word_count;
  logic                         word_error;
  logic         [          1:0] drain_count;
  logic                         discard;
  logic                         beat;
  logic                         last_beat;
  logic                         drained;
  logic                         dropped_early;

  logic                         out_full;
  job_t                         out_entry;
  queue_t                       out_queue;
  func_t                        out_func;
  logic         [DESC_BITS-1:0] out_desc;
  logic                         out_in_reset;

  assign discard = entry_dropped[entry];
  assign beat = (state == F_DATA) && desc_rd.data_valid && desc_rd.data_ready;
  assign last_beat = beat && (word_count == 3'(DESC_WORDS - 1));
  assign drained   = (state == F_DATA) && discard && (drain_count == DRAIN_WAIT) &&
      !desc_rd.id_busy[AXI_ID_QM] && !desc_rd.data_valid;
  assign dropped_early = (state == F_ADDR_HIGH) && (discard || (drop_valid && reset_funcs[func]));

  // QUEUED ENTRIES
  assign queued_ready = (state == F_IDLE);
  assign fetch_skip_valid = (state == F_IDLE) && queued_valid && entry_dropped[queued_entry];
  assign fetch_start_valid = (state == F_IDLE) && queued_valid && !entry_dropped[queued_entry];
  assign fetch_end_valid = last_beat || drained || dropped_early;
  assign fetch_entry = (state == F_IDLE) ? queued_entry : entry;
  assign fetch_end_error = word_error || desc_rd.data_err;
  assign fetch_end_tag = out_desc[63:32];

  // REQUEST
  assign desc_rd.req_bytes = field_bytes_t'(DESC_BYTES);
  assign desc_rd.req_func = func;
  assign desc_rd.req_id = AXI_ID_QM;
  assign desc_rd.req_raw = 1'b1;
  assign desc_rd.data_ready = (state == F_DATA) && (discard || !out_full);
  assign desc_rd.void_valid = 1'b0;
  assign desc_rd.void_id = AXI_ID_QM;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= F_IDLE;
      desc_rd.req_valid <= 1'b0;
      word_count        <= '0;
      word_error        <= 1'b0;
      drain_count       <= '0;
    end else begin
      case (state)
        F_IDLE: begin
          if (fetch_start_valid) state <= F_ADDR_LOW;
        end

        F_ADDR_LOW: state <= F_ADDR_HIGH;

        F_ADDR_HIGH: begin
          if (dropped_early) begin
            state <= F_IDLE;
          end else begin
            state             <= F_REQUEST;
            desc_rd.req_valid <= 1'b1;
          end
        end

        F_REQUEST: begin
          if (desc_rd.req_ready) begin
            state             <= F_DATA;
            desc_rd.req_valid <= 1'b0;
            word_count        <= '0;
            word_error        <= 1'b0;
            drain_count       <= '0;
          end
        end

        F_DATA: begin
          if (discard && drain_count != DRAIN_WAIT) drain_count <= drain_count + 2'd1;
          if (beat) begin
            word_count <= word_count + 3'd1;
            if (desc_rd.data_err) word_error <= 1'b1;
          end
          if (last_beat || drained) state <= F_IDLE;
        end

        default: state <= F_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_start_valid) begin
      entry <= queued_entry;
      queue <= entry_queue[queued_entry];
      func  <= entry_func[queued_entry];
      slot  <= entry_slot[queued_entry];
    end
  end

  // DESCRIPTOR ADDRESS IN TWO ADDS
  always_ff @(posedge clk) begin
    if (state == F_ADDR_LOW) begin
      {addr_carry, addr_low} <= {1'b0, sq_base[queue][17:6]} + {1'b0, slot};
      base_high <= sq_base[queue][63:18];
    end
    if (state == F_ADDR_HIGH) begin
      desc_rd.req_addr <= {base_high + 46'(addr_carry), addr_low, 6'b0};
    end
  end

  // JOB REGISTER
  assign out_in_reset   = reset_funcs[out_func];

  // A job of a function in reset is withdrawn so the dispatcher never sees it
  assign job_valid      = out_full && !out_in_reset && !entry_tamper[out_entry];
  assign job_tag        = out_entry;
  assign job_queue      = out_queue;
  assign job_func       = out_func;
  assign job_desc       = desc_t'(out_desc);
  assign dispatch_valid = job_valid && job_ready;
  assign dispatch_entry = out_entry;

  // A descriptor of a set's function is never loaded while the set is in service. One whose
  // last beat comes in the drop cycle is not yet marked dropped, and would otherwise be held
  // here through the set and offered to the dispatcher after it.
  // The clear is gated by out_full, because out_func still names the last job after it left,
  // and a descriptor of another function arriving in the drop cycle must be loaded.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_full <= 1'b0;
    end else if (drop_valid && out_full && out_in_reset) begin
      out_full <= 1'b0;
    end else if (dispatch_valid || (out_full && entry_tamper[out_entry])) begin
      out_full <= 1'b0;
    end else if (last_beat && !discard && !fetch_end_error && !entry_tamper[entry] &&
                 !reset_funcs[func]) begin
      out_full <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat && !discard) out_desc[64*word_count+:64] <= desc_rd.data;
    if (last_beat) begin
      out_entry <= entry;
      out_queue <= queue;
      out_func  <= func;
    end
  end

endmodule
