// Job table: one entry per job from fetch to retirement
module msl_qm_table
  import msl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ALLOCATION
    output logic            free_any,
    output job_t            free_entry,
    input  logic            alloc_valid,
    input  queue_t          alloc_queue,
    input  func_t           alloc_func,
    input  ring_idx_t       alloc_slot,
    input  logic      [4:0] alloc_seq,
    input  logic            alloc_oldest,

    // DESCRIPTOR FETCH
    input logic        fetch_skip_valid,   // dropped before its request
    input job_t        fetch_skip_entry,
    input logic        fetch_start_valid,
    input job_t        fetch_start_entry,
    input logic        fetch_end_valid,
    input job_t        fetch_end_entry,
    input logic        fetch_end_error,
    input logic [31:0] fetch_end_tag,
    input logic        dispatch_valid,
    input job_t        dispatch_entry,

    // END OF JOB
    input logic    end_valid,
    input job_t    end_entry,
    input status_e end_status,

    // COMPLETION WRITER
    output logic ready_any,             // oldest job of its queue, ended
    output job_t ready_entry,
    input  logic write_take_valid,
    input  job_t write_take_entry,
    input  logic retire_written_valid,
    input  job_t retire_written_entry,
    input  logic retire_skipped_valid,
    input  job_t retire_skipped_entry,
    input  logic write_dead_valid,      // dropped job whose completion write ended
    input  job_t write_dead_entry,

    // FUNCTION RESET
    input logic drop_valid,
    input logic [NUM_FUNCS-1:0] drop_funcs,
    input logic reset_active,  // dead entries wait for its end
    input logic [NUM_FUNCS-1:0] func_running,  // enabled, no reset waiting or running

    // TAMPER
    input logic tamper_rise,

    // ENTRY FIELDS
    output queue_t entry_queue[NUM_JOBS],
    output func_t entry_func[NUM_JOBS],
    output ring_idx_t entry_slot[NUM_JOBS],
    output status_e entry_status[NUM_JOBS],
    output logic [31:0] entry_tag[NUM_JOBS],
    output logic [NUM_JOBS-1:0] entry_dropped,
    output logic [NUM_JOBS-1:0] entry_tamper  // tamper rose before the dispatcher took it
);

  typedef enum logic [2:0] {
    ST_FREE,
    ST_QUEUED,    // waiting for its descriptor request
    ST_FETCH,
    ST_DISPATCH,  // descriptor held for the dispatcher
    ST_RUN,
    ST_DONE,
    ST_WRITE,     // completion write or retirement in progress
    ST_DEAD       // dropped, kept until the reset request ends
  } entry_state_e;

  entry_state_e                state         [NUM_JOBS];
  logic         [         4:0] seq           [NUM_JOBS];
  logic         [NUM_JOBS-1:0] oldest;
  logic         [NUM_JOBS-1:0] free_vec;
  logic         [NUM_JOBS-1:0] ready_vec;
  logic         [NUM_JOBS-1:0] live;
  job_t                        ready_pointer;
  logic         [NUM_JOBS-1:0] run_tamper;
  logic         [NUM_JOBS-1:0] held;

  function automatic job_t lowest_job(input logic [NUM_JOBS-1:0] vector);
    job_t index;
    index = '0;
    for (int e = NUM_JOBS - 1; e >= 0; e--) begin
      if (vector[e]) index = job_t'(e);
    end
    return index;
  endfunction

  // FREE AND READY ENTRIES
  // A function whose reset waits for the next set writes no completion,
  // because that set will drop the job.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int e = 0; e < NUM_JOBS; e++) held[e] <= !func_running[entry_func[e]];
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_JOBS; e++) begin
      free_vec[e]  = (state[e] == ST_FREE);
      ready_vec[e] = (state[e] == ST_DONE) && oldest[e] && !held[e];
      live[e]      = (state[e] != ST_FREE) && (state[e] != ST_DEAD) && !entry_dropped[e];
    end
  end

  assign free_any   = (free_vec != '0);
  assign free_entry = lowest_job(free_vec);

  // Round-robin among ready entries so no queue waits behind a busy one
  logic [NUM_JOBS-1:0] ready_after;

  assign ready_after = ready_vec & (({NUM_JOBS{1'b1}} << ready_pointer) << 1);
  assign ready_any   = (ready_vec != '0);
  assign ready_entry = (ready_after != '0) ? lowest_job(ready_after) : lowest_job(ready_vec);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_pointer <= '0;
    end else if (write_take_valid) begin
      ready_pointer <= write_take_entry;
    end
  end

  // ENTRIES
  for (genvar e = 0; e < NUM_JOBS; e++) begin : g_entry
    logic hit_alloc;
    logic hit_drop;
    logic successor;

    assign hit_alloc = alloc_valid && (free_entry == job_t'(e));
    assign hit_drop  = drop_valid && (state[e] != ST_FREE) && (state[e] != ST_DEAD) &&
        drop_funcs[entry_func[e]];

    // Next job of the queue once its oldest job retires
    assign successor = live[e] && (
        (retire_written_valid && (entry_queue[retire_written_entry] == entry_queue[e]) &&
         (seq[retire_written_entry] + 5'd1 == seq[e])) ||
        (retire_skipped_valid && (entry_queue[retire_skipped_entry] == entry_queue[e]) &&
         (seq[retire_skipped_entry] + 5'd1 == seq[e])));

    entry_state_e next_state;
    logic         next_dropped;

    always_comb begin
      next_state   = state[e];
      next_dropped = entry_dropped[e];
      if (fetch_skip_valid && fetch_skip_entry == job_t'(e)) next_state = ST_DEAD;
      if (fetch_start_valid && fetch_start_entry == job_t'(e)) next_state = ST_FETCH;
      if (fetch_end_valid && fetch_end_entry == job_t'(e)) begin
        if (entry_dropped[e]) next_state = ST_DEAD;
        else if (fetch_end_error || entry_tamper[e]) next_state = ST_DONE;
        else next_state = ST_DISPATCH;
      end
      if (state[e] == ST_DISPATCH && entry_tamper[e]) next_state = ST_DONE;
      if (dispatch_valid && dispatch_entry == job_t'(e)) next_state = ST_RUN;
      if (end_valid && end_entry == job_t'(e) && state[e] == ST_RUN) next_state = ST_DONE;
      if (write_take_valid && write_take_entry == job_t'(e)) next_state = ST_WRITE;
      if ((retire_written_valid && retire_written_entry == job_t'(e)) ||
          (retire_skipped_valid && retire_skipped_entry == job_t'(e))) begin
        next_state = ST_FREE;
      end
      if (write_dead_valid && write_dead_entry == job_t'(e)) next_state = ST_DEAD;
      if (state[e] == ST_DEAD && !reset_active) next_state = ST_FREE;

      // Entries with a request or a write on the bus finish it first
      if (hit_drop) begin
        case (next_state)
          ST_FREE, ST_DEAD:              ;
          ST_QUEUED, ST_FETCH, ST_WRITE: next_dropped = 1'b1;
          default:                       next_state = ST_DEAD;
        endcase
      end
      if (next_state == ST_FREE) next_dropped = 1'b0;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[e]         <= ST_FREE;
        entry_dropped[e] <= 1'b0;
        oldest[e]        <= 1'b0;
      end else if (hit_alloc) begin
        state[e]         <= ST_QUEUED;
        entry_dropped[e] <= 1'b0;
        oldest[e]        <= alloc_oldest;
      end else begin
        state[e]         <= next_state;
        entry_dropped[e] <= next_dropped;
        if (next_state == ST_FREE) oldest[e] <= 1'b0;
        else if (successor) oldest[e] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (hit_alloc) begin
        entry_queue[e] <= alloc_queue;
        entry_func[e]  <= alloc_func;
        entry_slot[e]  <= alloc_slot;
        seq[e]         <= alloc_seq;
      end
    end

    // A job not yet taken by the dispatcher when tamper rises ends TAMPER here
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_tamper[e] <= 1'b0;
      end else if (hit_alloc) begin
        entry_tamper[e] <= tamper_rise;
      end else if (tamper_rise && ((state[e] == ST_QUEUED) || (state[e] == ST_FETCH) ||
                                   (state[e] == ST_DISPATCH))) begin
        entry_tamper[e] <= 1'b1;
      end else if (next_state == ST_FREE) begin
        entry_tamper[e] <= 1'b0;
      end
    end

    // An end that left the dispatcher just before tamper rose can still
    // arrive with its own status, so a running job is marked here as well.
    // A job taken by the dispatcher in the cycle of the rise leaves
    // ST_DISPATCH before entry_tamper can end it, so it is marked too.
    always_ff @(posedge clk) begin
      if (!rst_n || hit_alloc) begin
        run_tamper[e] <= 1'b0;
      end else if (tamper_rise && ((state[e] == ST_RUN) || (dispatch_valid && dispatch_entry == job_t'(e)))) begin
        run_tamper[e] <= 1'b1;
      end
    end

    // A completion not yet taken for writing when tamper rises says TAMPER
    always_ff @(posedge clk) begin
      if (fetch_end_valid && fetch_end_entry == job_t'(e)) begin
        entry_tag[e]    <= fetch_end_error ? '0 : fetch_end_tag;
        entry_status[e] <= (entry_tamper[e] && !fetch_end_error) ? STS_TAMPER : STS_DESC_ERROR;
      end else if (state[e] == ST_DISPATCH && entry_tamper[e]) begin
        entry_status[e] <= STS_TAMPER;
      end else if ((tamper_rise || run_tamper[e]) && end_valid && end_entry == job_t'(e)) begin
        entry_status[e] <= STS_TAMPER;
      end else if (end_valid && end_entry == job_t'(e)) begin
        entry_status[e] <= end_status;
      end else if (tamper_rise && (state[e] == ST_DONE) && (entry_status[e] != STS_DESC_ERROR)) begin
        entry_status[e] <= STS_TAMPER;
      end
    end
  end

endmodule
