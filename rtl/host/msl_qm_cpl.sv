// Completion writer, one queue's completions in ring order
module msl_qm_cpl
  import msl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOBS READY TO RETIRE
    input  logic ready_any,
    input  job_t ready_entry,
    output logic write_take_valid,
    output job_t write_take_entry,

    // ENTRY FIELDS
    input queue_t                   entry_queue  [NUM_JOBS],
    input func_t                    entry_func   [NUM_JOBS],
    input ring_idx_t                entry_slot   [NUM_JOBS],
    input status_e                  entry_status [NUM_JOBS],
    input logic      [        31:0] entry_tag    [NUM_JOBS],
    input logic      [NUM_JOBS-1:0] entry_dropped,

    // QUEUE CONFIGURATION AND STATE
    input addr_t                      cq_base   [NUM_QUEUES],
    input logic      [           3:0] log2_size [NUM_QUEUES],
    input logic      [NUM_QUEUES-1:0] irq_enable,
    input ring_idx_t                  cq_tail   [NUM_QUEUES],
    input logic      [NUM_QUEUES-1:0] phase,
    input logic      [NUM_QUEUES-1:0] cpl_error,

    // TAMPER
    input logic tamper_rise,

    // FUNCTION RESET
    input logic                 drop_valid,
    input logic [NUM_FUNCS-1:0] reset_funcs,   // functions of the set in service
    input logic [NUM_FUNCS-1:0] reset_flr,     // of those, the ones reset by FLR
    input logic [NUM_FUNCS-1:0] func_running,  // enabled, no reset waiting or running
    input logic [NUM_FUNCS-1:0] flr_waiting,

    // QUEUE EVENTS
    output logic   reserve_valid,
    output queue_t reserve_queue,
    output logic   written_valid,
    output job_t   written_entry,
    output queue_t written_queue,
    output func_t  written_func,
    output logic   written_error,
    output logic   skipped_valid,
    output job_t   skipped_entry,
    output queue_t skipped_queue,
    output func_t  skipped_func,
    output logic   dead_valid,
    output job_t   dead_entry,
    output logic   irq_set_valid,
    output queue_t irq_set_queue,

    // COMPLETION WRITE
    msl_dma_wr_if.client cpl_wr
);

  localparam int unsigned MAX_WRITES = 4;

  typedef enum logic [2:0] {
    W_IDLE,
    W_ENTRY,
    W_QUEUE,
    W_ADDR_LOW,
    W_ADDR_HIGH,
    W_REQUEST,
    W_WORD_LOW,
    W_WORD_HIGH
  } write_state_e;

  write_state_e                            state;
  job_t                                    entry;
  queue_t                                  queue;
  func_t                                   func;
  ring_idx_t                               slot;
  status_e                                 status;
  logic         [                    31:0] tag;
  ring_idx_t                               tail;
  ring_idx_t                               head_after;
  logic                                    tail_phase;
  logic         [                    63:4] base;
  logic         [                    15:4] addr_low;
  logic                                    addr_carry;
  logic                                    outstanding_ready;
  logic                                    outstanding_valid;
  job_t                                    outstanding_entry;
  logic                                    queue_dead;
  logic                                    dropped_now;
  logic                                    abandon;
  logic                                    in_flr;
  logic                                    reset_served;
  logic                                    reset_wait;
  logic                                    request_q;
  logic                                    status_offered;
  logic         [$clog2(MAX_WRITES+1)-1:0] unused_count;

  // TAMPER UNTIL THE STATUS WORD IS OFFERED
  function automatic status_e tamper_status(input status_e current);
    if (tamper_rise && (current != STS_DESC_ERROR)) return STS_TAMPER;
    return current;
  endfunction

  // OUTSTANDING WRITES
  msl_fifo #(
      .DATA_BITS(JOB_BITS),
      .DEPTH    (MAX_WRITES)
  ) u_outstanding (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (cpl_wr.req_valid && cpl_wr.req_ready),
      .in_ready (outstanding_ready),
      .in_data  (entry),
      .out_valid(outstanding_valid),
      .out_ready(cpl_wr.rsp_valid),
      .out_data (outstanding_entry),
      .count    (unused_count)
  );

  assign cpl_wr.rsp_ready = 1'b1;

  // RESPONSES
  assign written_valid = cpl_wr.rsp_valid && outstanding_valid && !entry_dropped[outstanding_entry];
  assign written_entry = outstanding_entry;
  assign written_queue = entry_queue[outstanding_entry];
  assign written_func = entry_func[outstanding_entry];
  assign written_error = cpl_wr.rsp_err;
  assign irq_set_valid = written_valid && (cpl_wr.rsp_err || irq_enable[written_queue]);
  assign irq_set_queue = written_queue;

  // A completion not yet offered to the DMA is abandoned when its function is reset. Once its
  // slot is reserved only an FLR may abandon it, because the FLR also clears the CQ tail and a
  // function disable does not, which would leave a hole in the ring.
  // The DMA holds a completion write of a function under reset, so one
  // waiting at its request during an FLR of that function is withdrawn too.
  assign dropped_now = entry_dropped[entry] || (drop_valid && reset_funcs[func]);
  assign in_flr = reset_flr[func];

  // HELD WHILE A RESET WAITS
  // A function whose reset waits writes no completion, so a completion taken
  // just before the request reached the registers is held at its request
  // until the set is served. An FLR then abandons it. After a disable it is
  // written, because its CQ slot may already be reserved, unless an FLR of
  // the function arrives before it is taken, which holds it again.
  always_ff @(posedge clk) begin
    if (!rst_n || write_take_valid) reset_served <= 1'b0;
    else if ((state != W_IDLE) && (state != W_ENTRY) && reset_funcs[func]) reset_served <= 1'b1;
  end

  assign reset_wait = ((!func_running[func] && !reset_served) || flr_waiting[func]) && !reset_funcs[func];

  assign abandon = ((state == W_QUEUE) && entry_dropped[entry]) ||
      (((state == W_ADDR_LOW) || (state == W_ADDR_HIGH)) && dropped_now && in_flr) ||
      ((state == W_REQUEST) && in_flr);

  // A dropped job's response and an abandoned completion share one port
  assign queue_dead = abandon && !cpl_wr.rsp_valid;
  assign dead_valid = (cpl_wr.rsp_valid && outstanding_valid && entry_dropped[outstanding_entry]) ||
      queue_dead;
  assign dead_entry = cpl_wr.rsp_valid ? outstanding_entry : entry;

  // RETIRE OR RESERVE
  assign write_take_valid = (state == W_IDLE) && ready_any && outstanding_ready;
  assign write_take_entry = ready_entry;
  assign skipped_valid = (state == W_QUEUE) && !entry_dropped[entry] && cpl_error[queue];
  assign skipped_entry = entry;
  assign skipped_queue = queue;
  assign skipped_func = func;
  assign reserve_valid = (state == W_QUEUE) && !entry_dropped[entry] && !cpl_error[queue];
  assign reserve_queue = queue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= W_IDLE;
    end else begin
      case (state)
        W_IDLE:      if (write_take_valid) state <= W_ENTRY;
        W_ENTRY:     state <= W_QUEUE;
        W_QUEUE: begin
          if (reserve_valid) state <= W_ADDR_LOW;
          else if (skipped_valid || queue_dead) state <= W_IDLE;
        end
        W_ADDR_LOW: begin
          if (queue_dead) state <= W_IDLE;
          else if (!abandon) state <= W_ADDR_HIGH;
        end
        W_ADDR_HIGH: begin
          if (queue_dead) state <= W_IDLE;
          else if (!abandon) state <= W_REQUEST;
        end
        W_REQUEST: begin
          if (cpl_wr.req_valid && cpl_wr.req_ready) state <= W_WORD_LOW;
          else if (queue_dead) state <= W_IDLE;
        end
        W_WORD_LOW:  if (cpl_wr.data_valid && cpl_wr.data_ready) state <= W_WORD_HIGH;
        W_WORD_HIGH: if (cpl_wr.data_ready) state <= W_IDLE;
        default:     state <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (write_take_valid) entry <= ready_entry;
    if (state == W_ENTRY) begin
      queue  <= entry_queue[entry];
      func   <= entry_func[entry];
      slot   <= entry_slot[entry];
      status <= tamper_status(entry_status[entry]);
      tag    <= entry_tag[entry];
    end else if ((state != W_IDLE) && !status_offered) begin
      status <= tamper_status(status);
    end
    if (reserve_valid) begin
      tail       <= cq_tail[queue];
      tail_phase <= phase[queue];
      base       <= cq_base[queue][63:4];
      head_after <= (slot + ring_idx_t'(1)) & ~({RING_IDX_BITS{1'b1}} << log2_size[queue]);
    end
    if (state == W_ADDR_LOW) {addr_carry, addr_low} <= {1'b0, base[15:4]} + {1'b0, tail};
    if (state == W_ADDR_HIGH) cpl_wr.req_addr <= {base[63:16] + 48'(addr_carry), addr_low, 4'b0};
  end

  // REQUEST AND DATA
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q <= 1'b0;
    end else if (state == W_ADDR_HIGH && !abandon) begin
      request_q <= 1'b1;
    end else if ((cpl_wr.req_valid && cpl_wr.req_ready) || (state == W_REQUEST && queue_dead)) begin
      request_q <= 1'b0;
    end
  end

  assign cpl_wr.req_valid = request_q && !reset_wait;

  assign cpl_wr.req_bytes = field_bytes_t'(CPL_BYTES);
  assign cpl_wr.req_func = func;
  assign cpl_wr.req_id = AXI_ID_QM;
  assign cpl_wr.req_raw = 1'b1;
  // The DMA raises data_ready for a completion only once the completion's AW
  // request is valid at the port. The status word is offered the cycle after
  // data_ready is first seen and held from then on, so it carries every tamper
  // rise up to that AW request.
  always_ff @(posedge clk) begin
    if (!rst_n || (state != W_WORD_LOW)) begin
      status_offered <= 1'b0;
    end else if (cpl_wr.data_ready) begin
      status_offered <= 1'b1;
    end
  end

  assign cpl_wr.data_valid = ((state == W_WORD_LOW) && status_offered) || (state == W_WORD_HIGH);
  assign cpl_wr.data = (state == W_WORD_LOW) ?
      {status, 2'b0, queue, 4'b0, head_after, tag} : {7'b0, tail_phase, 56'b0};

endmodule
