// Queue manager against free models of the register block, the DMA and the dispatcher
module msl_qm_formal
  import msl_pkg::*;
#(
    parameter bit PROGRESS = 1'b0,  // no resets or tamper, and bounded memory and dispatcher waits
    parameter bit STRENGTHEN = 1'b0  // invariants for the unbounded progress proof
) (
    input logic clk,

    // REGISTER BLOCK
    input logic                       scrub_done,
    input logic                       tamper,
    input func_t                      bind_func  [NUM_QUEUES],
    input logic      [           7:0] weight     [NUM_QUEUES],
    input logic      [           4:0] queue_cap  [NUM_QUEUES],
    input ring_idx_t                  sq_tail    [NUM_QUEUES],
    input ring_idx_t                  cq_head    [NUM_QUEUES],
    input logic      [NUM_QUEUES-1:0] enable,
    input logic      [NUM_QUEUES-1:0] irq_enable,
    input logic      [NUM_QUEUES-1:0] ring_reset,
    input logic      [NUM_QUEUES-1:0] tail_error,
    input logic      [           4:0] func_cap   [ NUM_FUNCS],
    input logic      [ NUM_FUNCS-1:0] func_enable,
    input logic      [ NUM_FUNCS-1:0] flr_waiting,
    input logic                       irq_ready,

    // RESET BUS
    input logic                 reset_valid,
    input logic [NUM_FUNCS-1:0] reset_funcs,
    input logic [NUM_FUNCS-1:0] reset_flrs,
    input logic                 reset_all,

    // DESCRIPTOR READS
    input logic        rd_req_ready,
    input logic        rd_data_offer,
    input logic [63:0] rd_data,
    input logic        rd_data_err,
    input logic        rd_void,

    // COMPLETION WRITES
    input logic wr_req_ready,
    input logic wr_data_ready,
    input logic wr_rsp_valid,
    input logic wr_rsp_err,

    // DISPATCHER
    input logic    job_ready,
    input logic    end_valid,
    input job_t    end_tag,
    input status_e end_status
);

  localparam int unsigned RING_SLOTS = 4;
  localparam int unsigned LOG2_SLOTS = 2;

  // The rings of queue 0 cross the carry points of both address adds
  localparam addr_t SQ_BASE[NUM_QUEUES] = '{64'h0003_FF80, 64'h8000_0000};
  localparam addr_t CQ_BASE[NUM_QUEUES] = '{64'h0000_FFE0, 64'h8000_1000};

  logic rst_n = 1'b0;
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    rst_n      <= 1'b1;
    past_valid <= 1'b1;
  end

  msl_qcfg_if qcfg ();
  msl_fnrst_if fnrst ();
  msl_dma_rd_if desc_rd ();
  msl_dma_wr_if cpl_wr ();
  msl_job_if job ();

  logic   irq_valid;
  queue_t irq_queue;
  func_t  irq_func;

  msl_qm u_qm (
      .clk       (clk),
      .rst_n     (rst_n),
      .scrub_done(scrub_done),
      .tamper    (tamper),
      .qcfg      (qcfg),
      .fnrst     (fnrst),
      .desc_rd   (desc_rd),
      .cpl_wr    (cpl_wr),
      .job       (job),
      .irq_valid (irq_valid),
      .irq_ready (irq_ready),
      .irq_queue (irq_queue),
      .irq_func  (irq_func)
  );

  // CONFIGURATION
  // Bindings change only while a queue is disabled and idle, so they are held constant here
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_config
    assign qcfg.sq_base[q]   = SQ_BASE[q];
    assign qcfg.cq_base[q]   = CQ_BASE[q];
    assign qcfg.log2_size[q] = 4'(LOG2_SLOTS);
    assign qcfg.bind_func[q] = bind_func[q];
    assign qcfg.weight[q]    = weight[q];
    assign qcfg.queue_cap[q] = queue_cap[q];
    assign qcfg.sq_tail[q]   = sq_tail[q];
    assign qcfg.cq_head[q]   = cq_head[q];
  end

  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_func_config
    assign qcfg.func_cap[f] = func_cap[f];
  end

  assign qcfg.enable      = enable;
  assign qcfg.irq_enable  = irq_enable;
  assign qcfg.ring_reset  = ring_reset;
  assign qcfg.tail_error  = tail_error;
  assign qcfg.func_enable = func_enable;
  assign qcfg.flr_waiting = flr_waiting;

  func_t bind_func_prev[NUM_QUEUES];

  always_ff @(posedge clk) bind_func_prev <= bind_func;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (past_valid) assume (bind_func[q] == bind_func_prev[q]);
      // An accepted CONFIG write resets the ring
      if (ring_reset[q]) assume (!enable[q] && qcfg.idle[q]);
    end
  end

  // RESET BUS
  logic reset_start;

  msl_fnrst_formal u_reset_bus (
      .clk        (clk),
      .rst_n      (rst_n),
      .reset_valid(reset_valid),
      .reset_funcs(reset_funcs),
      .reset_flrs (reset_flrs),
      .reset_all  (reset_all),
      .reset_start(reset_start),
      .fnrst      (fnrst)
  );

  function automatic logic reset_hits(input func_t func);
    return reset_valid && reset_funcs[func];
  endfunction

  // The register block lowers the fetch enable of every function it resets
  always_comb begin
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (reset_hits(func_t'(f)) || flr_waiting[f]) assume (!func_enable[f]);
    end
  end

  // DESCRIPTOR READ MODEL
  // Eight words per request in order on ID 0. Once the reset of the request's function has
  // been seen, the rest of its words may be voided. The ID is shown busy without delay.
  logic  [3:0] rd_words;
  func_t       rd_func;
  logic        rd_voidable;
  logic        rd_held;

  assign desc_rd.req_ready  = rd_req_ready;
  assign desc_rd.data_valid = rd_data_offer && (rd_words != '0) && !rd_void;
  assign desc_rd.data       = rd_data;
  assign desc_rd.data_id    = AXI_ID_QM;
  assign desc_rd.data_last  = (rd_words == 4'd1);
  assign desc_rd.data_err   = rd_data_err;
  assign desc_rd.id_busy    = {{((1 << AXI_ID_BITS) - 1) {1'b0}}, rd_words != '0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_words    <= '0;
      rd_voidable <= 1'b0;
      rd_held     <= 1'b0;
    end else begin
      rd_held <= desc_rd.data_valid && !desc_rd.data_ready;
      if (desc_rd.req_valid && desc_rd.req_ready) begin
        rd_words    <= 4'(DESC_BYTES / 8);
        rd_func     <= desc_rd.req_func;
        rd_voidable <= 1'b0;
      end else if (rd_void) begin
        rd_words <= '0;
      end else if (desc_rd.data_valid && desc_rd.data_ready) begin
        rd_words <= rd_words - 4'd1;
      end
      if (rd_words != '0 && reset_hits(rd_func)) rd_voidable <= 1'b1;
    end
  end

  logic [63:0] rd_data_prev;
  logic        rd_err_prev;

  always_ff @(posedge clk) begin
    rd_data_prev <= rd_data;
    rd_err_prev  <= rd_data_err;
  end

  always_comb begin
    if (rd_void) assume (rd_voidable && !rd_held);
    if (rd_held) begin
      assume (rd_data_offer && rd_data == rd_data_prev && rd_data_err == rd_err_prev);
    end
  end

  // COMPLETION WRITE MODEL
  // Two beats per request, and one response for each request whose beats were all taken
  logic [1:0] wr_beats;
  logic [2:0] wr_owed;
  logic       wr_last_beat;

  assign cpl_wr.req_ready  = wr_req_ready;
  assign cpl_wr.data_ready = wr_data_ready && (wr_beats != '0);
  assign cpl_wr.rsp_valid  = wr_rsp_valid && (wr_owed != '0);
  assign cpl_wr.rsp_id     = AXI_ID_QM;
  assign cpl_wr.rsp_err    = wr_rsp_err;
  assign wr_last_beat      = cpl_wr.data_valid && cpl_wr.data_ready && (wr_beats == 2'd1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_beats <= '0;
      wr_owed  <= '0;
    end else begin
      if (cpl_wr.req_valid && cpl_wr.req_ready) wr_beats <= 2'd2;
      else if (cpl_wr.data_valid && cpl_wr.data_ready) wr_beats <= wr_beats - 2'd1;
      wr_owed <= wr_owed + 3'(wr_last_beat) - 3'(cpl_wr.rsp_valid);
    end
  end

  // DISPATCHER MODEL
  // A job may end while the dispatcher holds it, which stops at the reset of its function
  logic  [NUM_JOBS-1:0] running;
  func_t                running_func[NUM_JOBS];

  assign job.job_ready  = job_ready;
  assign job.end_valid  = end_valid;
  assign job.end_tag    = end_tag;
  assign job.end_status = end_status;

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_JOBS; e++) begin
      if (!rst_n) begin
        running[e] <= 1'b0;
      end else if (job.job_valid && job.job_ready && job.job_tag == job_t'(e)) begin
        running[e]      <= 1'b1;
        running_func[e] <= job.job_func;
      end else if ((end_valid && end_tag == job_t'(e)) || reset_hits(running_func[e])) begin
        running[e] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (end_valid) assume (running[end_tag]);
  end

  // RING TRACKING
  // A ring restarts on a reset of its ring or an FLR of its function. A queue stays clean
  // while none of its jobs has been dropped since then, and only then must every fetched
  // descriptor complete in ring order.
  ring_idx_t                  fetch_next[NUM_QUEUES];
  ring_idx_t                  cpl_next  [NUM_QUEUES];
  logic      [NUM_QUEUES-1:0] cpl_phase;
  logic      [RING_SLOTS-1:0] pending   [NUM_QUEUES];
  logic      [RING_SLOTS-1:0] excused   [NUM_QUEUES];
  logic      [NUM_QUEUES-1:0] clean;
  logic      [NUM_QUEUES-1:0] restart;
  logic      [NUM_QUEUES-1:0] dropped;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      dropped[q] = reset_start && reset_hits(bind_func[q]);
      restart[q] = ring_reset[q] || (dropped[q] && reset_flrs[bind_func[q]]);
    end
  end

  // Descriptor request
  logic                       rd_request;
  logic                       rd_discard;
  logic      [NUM_QUEUES-1:0] rd_hit;
  ring_idx_t                  rd_slot    [NUM_QUEUES];

  assign rd_request = desc_rd.req_valid && desc_rd.req_ready;

  // The request of a job dropped while it waited on the bus is read and discarded
  assign rd_discard = u_qm.u_fetch.discard;

  always_comb begin
    addr_t offset;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      offset = desc_rd.req_addr - SQ_BASE[q];
      rd_hit[q] = (offset < addr_t'(64 * RING_SLOTS));
      rd_slot[q] = ring_idx_t'(offset >> 6);
    end
  end

  // Completion request, then its two beats
  logic                       wr_request;
  logic      [NUM_QUEUES-1:0] wr_hit;
  ring_idx_t                  wr_index           [NUM_QUEUES];
  logic                       wr_first_beat;
  logic                       wr_second_beat;
  queue_t                     beat_queue;
  ring_idx_t                  beat_head;
  ring_idx_t                  beat_slot;
  queue_t                     cpl_queue;
  ring_idx_t                  cpl_index;
  logic                       cpl_clean;
  logic                       cpl_phase_expected;

  assign wr_request = cpl_wr.req_valid && cpl_wr.req_ready;
  assign wr_first_beat = cpl_wr.data_valid && cpl_wr.data_ready && (wr_beats == 2'd2);
  assign wr_second_beat = wr_last_beat;
  assign beat_head = cpl_wr.data[32+:RING_IDX_BITS];
  assign beat_queue = cpl_wr.data[36+RING_IDX_BITS+:QUEUE_BITS];
  assign beat_slot = (beat_head - ring_idx_t'(1)) & ring_idx_t'(RING_SLOTS - 1);

  always_comb begin
    addr_t offset;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      offset = cpl_wr.req_addr - CQ_BASE[q];
      wr_hit[q] = (offset < addr_t'(16 * RING_SLOTS));
      wr_index[q] = ring_idx_t'(offset >> 4);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_request) begin
      cpl_queue          <= wr_hit[1] ? queue_t'(1) : queue_t'(0);
      cpl_index          <= wr_hit[1] ? wr_index[1] : wr_index[0];
      cpl_clean          <= wr_hit[1] ? clean[1] : clean[0];
      cpl_phase_expected <= wr_hit[1] ? cpl_phase[1] : cpl_phase[0];
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_track
    logic [RING_SLOTS-1:0] fetched;
    logic [RING_SLOTS-1:0] completed;

    assign fetched = (rd_request && rd_hit[q] && !rd_discard) ? RING_SLOTS'(1) << rd_slot[q] : '0;
    assign completed = (wr_first_beat && cpl_queue == queue_t'(q)) ? RING_SLOTS'(1) << beat_slot : '0;

    always_ff @(posedge clk) begin
      if (!rst_n || restart[q]) begin
        fetch_next[q] <= '0;
        cpl_next[q]   <= '0;
        cpl_phase[q]  <= 1'b1;
        clean[q]      <= 1'b1;
      end else begin
        if (rd_request && rd_hit[q] && !rd_discard) fetch_next[q] <= rd_slot[q] + ring_idx_t'(1);
        if (wr_request && wr_hit[q]) begin
          cpl_next[q] <= cpl_next[q] + ring_idx_t'(1);
          if (cpl_next[q] == ring_idx_t'(RING_SLOTS - 1)) cpl_phase[q] <= !cpl_phase[q];
        end
        if (dropped[q]) clean[q] <= 1'b0;
      end
    end

    // A dropped job may still write the completion whose slot it had reserved
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending[q] <= '0;
        excused[q] <= '0;
      end else if (dropped[q]) begin
        pending[q] <= '0;
        excused[q] <= (excused[q] | pending[q] | fetched) & ~completed;
      end else if (ring_reset[q]) begin
        pending[q] <= '0;
        excused[q] <= excused[q] & ~completed;
      end else begin
        pending[q] <= (pending[q] | fetched) & ~completed;
        excused[q] <= excused[q] & ~completed & ~fetched;
      end
    end
  end

  // FETCH TO COMPLETION
  // With every memory wait at most MEMORY_WAIT cycles and every dispatcher
  // wait or run at most JOB_WAIT, each fetched descriptor's completion is
  // taken for writing within the bound of msl_qm_progress
  localparam int unsigned MEMORY_WAIT = 1;
  localparam int unsigned JOB_WAIT = 1;

  logic [NUM_JOBS-1:0] progress_watched;
  logic [        15:0] progress_age     [NUM_JOBS];
  logic [        15:0] wait_most;
  logic [        15:0] job_most;
  logic [        31:0] progress_bound;

  msl_qm_progress u_progress (
      .clk             (clk),
      .rst_n           (rst_n),
      .fetch_end_valid (u_qm.fetch_end_valid),
      .fetch_end_entry (u_qm.fetch_entry),
      .dispatch_valid  (u_qm.dispatch_valid),
      .dispatch_entry  (u_qm.dispatch_entry),
      .end_valid       (end_valid),
      .end_entry       (end_tag),
      .write_take_valid(u_qm.write_take_valid),
      .write_take_entry(u_qm.write_take_entry),
      .entry_queue     (u_qm.entry_queue),
      .entry_func      (u_qm.entry_func),
      .entry_dropped   (u_qm.entry_dropped),
      .reset_valid     (reset_valid),
      .reset_funcs     (reset_funcs),
      .tamper          (tamper),
      .func_enable     (func_enable),
      .ring_reset      (ring_reset),
      .job_valid       (job.job_valid),
      .job_ready       (job_ready),
      .wr_req_valid    (cpl_wr.req_valid),
      .wr_req_ready    (cpl_wr.req_ready),
      .wr_data_valid   (cpl_wr.data_valid),
      .wr_data_ready   (cpl_wr.data_ready),
      .wr_rsp_valid    (cpl_wr.rsp_valid),
      .watched         (progress_watched),
      .age             (progress_age),
      .wait_most       (wait_most),
      .job_most        (job_most),
      .bound           (progress_bound)
  );

  // Entries whose job went to the dispatcher, for the cover
  logic [NUM_JOBS-1:0] dispatched;

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_JOBS; e++) begin
      if (!rst_n || (u_qm.fetch_end_valid && u_qm.fetch_entry == job_t'(e))) dispatched[e] <= 1'b0;
      else if (u_qm.dispatch_valid && u_qm.dispatch_entry == job_t'(e)) dispatched[e] <= 1'b1;
    end
  end

  if (PROGRESS) begin : g_progress
    always_comb begin
      assume (!reset_valid && !tamper && ring_reset == '0 && func_enable == '1);
      assume (wait_most <= 16'(MEMORY_WAIT) && job_most <= 16'(JOB_WAIT));
      if (rst_n) begin
        completion_taken :
        cover (u_qm.write_take_valid && progress_watched[u_qm.write_take_entry] &&
               dispatched[u_qm.write_take_entry]);
      end
    end

    for (genvar e = 0; e < NUM_JOBS; e++) begin : g_entry
      always_comb begin
        if (rst_n && progress_watched[e]) begin
          completion_within_bound : assert (32'(progress_age[e]) < progress_bound);
        end
      end
    end
  end

  // PROPERTIES
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_check
    always_comb begin
      if (rst_n && rd_request && rd_hit[q]) begin
        descriptor_aligned : assert (desc_rd.req_addr[5:0] == '0);
      end
      if (rst_n && rd_request && rd_hit[q] && !rd_discard) begin
        refetch_of_pending_slot : assert (!pending[q][rd_slot[q]]);
        if (clean[q]) fetch_in_ring_order : assert (rd_slot[q] == fetch_next[q]);
      end
      if (rst_n && wr_request && wr_hit[q]) begin
        completion_in_ring_order : assert (wr_index[q] == cpl_next[q]);
        completion_aligned : assert (cpl_wr.req_addr[3:0] == '0);
      end
      // Nothing lost while the queue is clean and had no completion-write error
      if (rst_n && clean[q] && !qcfg.cpl_error[q] && qcfg.idle[q] && !restart[q]) begin
        fetched_descriptor_completed : assert (pending[q] == '0);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (rd_request) descriptor_address_known : assert (rd_hit != '0);
      if (wr_request) completion_address_known : assert (wr_hit != '0);
      if (wr_first_beat) begin
        completion_queue : assert (beat_queue == cpl_queue);
        one_completion_per_descriptor :
        assert (pending[cpl_queue][beat_slot] || excused[cpl_queue][beat_slot]);
        if (cpl_clean) completion_of_its_slot : assert (beat_slot == cpl_index);
      end
      if (wr_second_beat) completion_phase : assert (cpl_wr.data[56] == cpl_phase_expected);
    end
  end

  // PROGRESS INVARIANTS
  // These are asserted like every other property, so they are proved and never narrow the inputs.
  // taken_in_time bounds the cycles each watched entry still needs before its completion is taken.
  if (PROGRESS && STRENGTHEN) begin : g_invariants
    // Encodings of the state enums of the table, the fetch and the writer
    localparam logic [2:0] ST_FREE = 3'd0;
    localparam logic [2:0] ST_QUEUED = 3'd1;
    localparam logic [2:0] ST_FETCH = 3'd2;
    localparam logic [2:0] ST_DISPATCH = 3'd3;
    localparam logic [2:0] ST_RUN = 3'd4;
    localparam logic [2:0] ST_DONE = 3'd5;
    localparam logic [2:0] ST_WRITE = 3'd6;
    localparam logic [2:0] F_IDLE = 3'd0;
    localparam logic [2:0] F_ADDR_HIGH = 3'd2;
    localparam logic [2:0] F_REQUEST = 3'd3;
    localparam logic [2:0] F_DATA = 3'd4;
    localparam logic [2:0] W_IDLE = 3'd0;
    localparam logic [2:0] W_ENTRY = 3'd1;
    localparam logic [2:0] W_QUEUE = 3'd2;
    localparam logic [2:0] W_ADDR_LOW = 3'd3;
    localparam logic [2:0] W_ADDR_HIGH = 3'd4;
    localparam logic [2:0] W_REQUEST = 3'd5;
    localparam logic [2:0] W_WORD_LOW = 3'd6;
    localparam logic [2:0] W_WORD_HIGH = 3'd7;
    localparam int unsigned MAX_WRITES = 4;

    logic [2:0] entry_state[NUM_JOBS];
    logic [4:0] distance[NUM_JOBS];  // to the next sequence number of its queue
    logic [NUM_JOBS-1:0] live;
    logic [NUM_JOBS-1:0] fetched;
    logic [4:0] queue_entries[NUM_QUEUES];
    logic [2:0] queued_entries;
    logic [2:0] write_entries;
    logic [2:0] fetch_state;
    logic [2:0] write_state;
    logic write_holds;  // entry taken, its request not yet accepted
    logic write_beats;
    logic [2:0] queued_count;
    logic [2:0] outstanding_count;
    job_t queued_at[NUM_JOBS];
    job_t outstanding_at[MAX_WRITES];

    always_comb begin
      fetch_state       = 3'(u_qm.u_fetch.state);
      write_state       = 3'(u_qm.u_cpl.state);
      write_holds       = (write_state != W_IDLE) && (write_state < W_WORD_LOW);
      write_beats       = (write_state == W_WORD_LOW) || (write_state == W_WORD_HIGH);
      queued_count      = 3'(u_qm.u_queued.count);
      outstanding_count = 3'(u_qm.u_cpl.u_outstanding.count);
      queued_entries    = '0;
      write_entries     = '0;
      for (int q = 0; q < NUM_QUEUES; q++) queue_entries[q] = '0;
      for (int e = 0; e < NUM_JOBS; e++) begin
        entry_state[e] = 3'(u_qm.u_table.state[e]);
        live[e] = (entry_state[e] != ST_FREE);
        fetched[e] = (entry_state[e] >= ST_DISPATCH) && (entry_state[e] <= ST_WRITE);
        distance[e] = u_qm.u_queues.next_seq[u_qm.entry_queue[e]] - u_qm.u_table.seq[e];
        queued_at[e] = u_qm.u_queued.storage[job_t'(u_qm.u_queued.rd_ptr+job_t'(e))];
        queued_entries = queued_entries + 3'(entry_state[e] == ST_QUEUED);
        write_entries = write_entries + 3'(entry_state[e] == ST_WRITE);
        if (live[e]) queue_entries[u_qm.entry_queue[e]] = queue_entries[u_qm.entry_queue[e]] + 5'd1;
      end
      for (int i = 0; i < MAX_WRITES; i++) begin
        outstanding_at[i] =
            u_qm.u_cpl.u_outstanding.storage[2'(u_qm.u_cpl.u_outstanding.rd_ptr+2'(i))];
      end
    end

    // REMAINING CYCLES
    // Each bound falls by at least one a cycle while the longest waits seen stay the same. A
    // longer wait raises the checker's bound by more than it raises these.
    logic [31:0] wait_bound;
    logic [31:0] job_bound;
    logic [31:0] write_hold;
    logic [31:0] writer_left;  // until the writer is idle
    logic [31:0] done_left[NUM_JOBS];  // until the job has ended
    logic [31:0] take_left[NUM_JOBS];
    logic [31:0] retire_left[NUM_JOBS];
    job_t ahead[NUM_JOBS];  // entries the round-robin may serve first
    logic [1:0] position[NUM_JOBS];  // place among the outstanding writes

    always_comb begin
      wait_bound = 32'(wait_most);
      job_bound  = 32'(job_most);
      write_hold = 32'd8 + 32'd3 * wait_bound;

      // Writer
      case (write_state)
        W_IDLE:      writer_left = '0;
        W_ENTRY:     writer_left = 32'd7 + 32'd3 * wait_bound;
        W_QUEUE:     writer_left = 32'd6 + 32'd3 * wait_bound;
        W_ADDR_LOW:  writer_left = 32'd5 + 32'd3 * wait_bound;
        W_ADDR_HIGH: writer_left = 32'd4 + 32'd3 * wait_bound;
        W_REQUEST:   writer_left = 32'd3 + 32'd3 * wait_bound - 32'(u_progress.req_wait);
        W_WORD_LOW: begin
          writer_left = u_qm.u_cpl.status_offered ? 32'd3 :
              32'd2 + 32'd2 * wait_bound - 32'(u_progress.data_wait);
        end
        default:     writer_left = 32'd1 + wait_bound - 32'(u_progress.data_wait);
      endcase

      // Dispatcher and round-robin
      for (int e = 0; e < NUM_JOBS; e++) begin
        ahead[e] = job_t'(e) - u_qm.u_table.ready_pointer - job_t'(1);
        position[e] = '0;
        for (int i = MAX_WRITES - 1; i >= 0; i--) begin
          if (3'(i) < outstanding_count && outstanding_at[i] == job_t'(e)) position[e] = 2'(i);
        end
        case (entry_state[e])
          ST_DISPATCH: done_left[e] = 32'd2 + 32'd2 * job_bound - 32'(u_progress.offer_wait);
          ST_RUN:      done_left[e] = 32'd1 + job_bound - 32'(u_progress.run_age[e]);
          default:     done_left[e] = '0;
        endcase
        take_left[e]   = '0;
        retire_left[e] = '0;
      end

      // Oldest entry of each queue first, then each entry from the one before it
      for (int rank = 0; rank < NUM_JOBS; rank++) begin
        for (int e = 0; e < NUM_JOBS; e++) begin
          if (live[e] && 32'(distance[e]) + 32'(rank) ==
                         32'(u_qm.u_queues.inflight[u_qm.entry_queue[e]])) begin
            if (rank == 0 && entry_state[e] == ST_DONE) begin
              take_left[e] = writer_left + 32'(ahead[e]) * write_hold;
            end else if (rank == 0) begin
              take_left[e] = done_left[e] + 32'd4 * write_hold - 32'd1;
            end
            for (int f = 0; f < NUM_JOBS; f++) begin
              if (rank != 0 && live[f] && u_qm.entry_queue[f] == u_qm.entry_queue[e] &&
                  distance[f] == distance[e] + 5'd1) begin
                take_left[e] = ((retire_left[f] > done_left[e]) ? retire_left[f] : done_left[e]) +
                    32'd4 * write_hold;
              end
            end
            if (entry_state[e] != ST_WRITE) begin
              retire_left[e] = take_left[e] + write_hold + 32'd3 + 32'd4 * wait_bound;
            end else if (write_state != W_IDLE && u_qm.u_cpl.entry == job_t'(e)) begin
              retire_left[e] = writer_left + 32'd3 + 32'd4 * wait_bound;
            end else begin
              retire_left[e] = wait_bound - 32'(u_progress.rsp_wait) +
                  32'(position[e]) * (wait_bound + 32'd1);
            end
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        started : assert (past_valid);
        reset_free : assert (!u_qm.reset_seen && !u_qm.tamper_q && !rd_voidable);

        // Queued entries and fetch
        queued_fifo :
        assert (queued_count == queued_entries &&
                              u_qm.u_queued.wr_ptr == u_qm.u_queued.rd_ptr + job_t'(queued_count));
        fetch_state_known : assert (fetch_state <= F_DATA);
        if (fetch_state != F_IDLE) begin
          fetch_fields :
          assert (u_qm.u_fetch.queue == u_qm.entry_queue[u_qm.u_fetch.entry] &&
                                 u_qm.u_fetch.func == u_qm.entry_func[u_qm.u_fetch.entry]);
        end
        if (u_qm.u_fetch.out_full) begin
          dispatch_fields :
          assert (u_qm.u_fetch.out_func == u_qm.entry_func[u_qm.u_fetch.out_entry]);
        end
        fetch_request : assert (desc_rd.req_valid == (fetch_state == F_REQUEST));
        if (fetch_state == F_DATA)
          read_words :
          assert (rd_words == 4'd8 - 4'(u_qm.u_fetch.word_count));
          else read_idle : assert (rd_words == '0 && !rd_held);
        if (!u_qm.u_fetch.out_full) offer_wait_clear : assert (u_progress.offer_wait == '0);

        // Writer and the write model
        if (write_state != W_IDLE)
          writer_entry : assert (entry_state[u_qm.u_cpl.entry] == ST_WRITE);
        if (write_state != W_IDLE && write_state != W_ENTRY) begin
          writer_fields :
          assert (u_qm.u_cpl.queue == u_qm.entry_queue[u_qm.u_cpl.entry] &&
                                  u_qm.u_cpl.func == u_qm.entry_func[u_qm.u_cpl.entry]);
        end
        outstanding_fifo :
        assert (write_entries == outstanding_count + 3'(write_holds) &&
                                   u_qm.u_cpl.u_outstanding.wr_ptr ==
                                   u_qm.u_cpl.u_outstanding.rd_ptr + 2'(outstanding_count));
        if (write_beats) begin
          outstanding_last :
          assert (outstanding_count != '0 &&
                                     outstanding_at[2'(outstanding_count-3'd1)] == u_qm.u_cpl.entry);
        end
        write_request : assert (u_qm.u_cpl.request_q == (write_state == W_REQUEST));
        if (u_qm.u_cpl.status_offered) offered_in_beats : assert (write_beats);
        write_beats_left :
        assert (wr_beats == ((write_state == W_WORD_LOW) ? 2'd2 :
                                                (write_state == W_WORD_HIGH) ? 2'd1 : 2'd0));
        responses_owed :
        assert (3'(wr_owed) == outstanding_count - 3'(write_beats) && u_progress.owed == wr_owed);
        words_owed :
        assert (u_progress.words_owed == write_beats &&
                             u_progress.beat_high == (write_state == W_WORD_HIGH));
        if (write_state != W_REQUEST) request_wait_clear : assert (u_progress.req_wait == '0);
        if (u_qm.u_cpl.status_offered && write_state == W_WORD_LOW) begin
          offered_after_wait : assert (u_progress.data_wait == 16'd1);
        end
        if (!write_beats) word_wait_clear : assert (u_progress.data_wait == '0);
        if (wr_owed == '0) response_wait_clear : assert (u_progress.rsp_wait == '0);
      end
    end

    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
      always_comb begin
        if (rst_n) queue_count : assert (u_qm.u_queues.inflight[q] == queue_entries[q]);
      end
    end

    // Queued and outstanding entries in order
    for (genvar i = 0; i < NUM_JOBS; i++) begin : g_place
      always_comb begin
        if (rst_n && 3'(i) < queued_count)
          queued_entry : assert (entry_state[queued_at[i]] == ST_QUEUED);
        if (rst_n && 3'(i) < outstanding_count) begin
          outstanding_entry : assert (entry_state[outstanding_at[i]] == ST_WRITE);
          if (write_holds) outstanding_not_held : assert (outstanding_at[i] != u_qm.u_cpl.entry);
        end
      end

      for (genvar j = i + 1; j < NUM_JOBS; j++) begin : g_later
        always_comb begin
          if (rst_n && 3'(j) < queued_count) begin
            queued_unique : assert (queued_at[i] != queued_at[j]);
            if (u_qm.entry_queue[queued_at[i]] == u_qm.entry_queue[queued_at[j]]) begin
              queued_in_order : assert (distance[queued_at[i]] > distance[queued_at[j]]);
            end
          end
          if (rst_n && 3'(j) < outstanding_count) begin
            outstanding_unique : assert (outstanding_at[i] != outstanding_at[j]);
          end
        end
      end
    end

    // Entries
    for (genvar e = 0; e < NUM_JOBS; e++) begin : g_entry
      always_comb begin
        if (rst_n) begin
          entry_kept :
          assert (!u_qm.entry_dropped[e] && !u_qm.entry_tamper[e] &&
                               !u_qm.u_table.run_tamper[e] && !u_qm.u_table.held[e]);
          entry_state_known : assert (entry_state[e] <= ST_WRITE);
          if (live[e]) begin
            sequence_in_window :
            assert (distance[e] != '0 &&
                                         distance[e] <= u_qm.u_queues.inflight[u_qm.entry_queue[e]]);
            oldest_entry :
            assert (u_qm.u_table.oldest[e] ==
                                   (distance[e] == u_qm.u_queues.inflight[u_qm.entry_queue[e]]));
          end else begin
            free_not_oldest : assert (!u_qm.u_table.oldest[e]);
          end
          if (entry_state[e] == ST_WRITE) writing_oldest : assert (u_qm.u_table.oldest[e]);
          fetch_entry :
          assert ((entry_state[e] == ST_FETCH) ==
                                (fetch_state != F_IDLE && u_qm.u_fetch.entry == job_t'(e)));
          dispatch_entry :
          assert ((entry_state[e] == ST_DISPATCH) ==
                                   (u_qm.u_fetch.out_full && u_qm.u_fetch.out_entry == job_t'(e)));
          job_running :
          assert (running[e] == (entry_state[e] == ST_RUN) &&
                                u_progress.running[e] == (entry_state[e] == ST_RUN));
          if (!u_progress.running[e]) run_age_clear : assert (u_progress.run_age[e] == '0);
          watched_entry :
          assert (progress_watched[e] == ((entry_state[e] >= ST_DISPATCH) &&
                                                         (entry_state[e] <= ST_DONE)));
          if (progress_watched[e]) begin
            taken_in_time : assert (32'(progress_age[e]) + take_left[e] < progress_bound);
          end
        end
      end

      for (genvar f = 0; f < NUM_JOBS; f++) begin : g_other
        if (e != f) begin : g_pair
          always_comb begin
            if (rst_n && live[e] && live[f] && u_qm.entry_queue[e] == u_qm.entry_queue[f]) begin
              sequence_unique : assert (distance[e] != distance[f]);
              // An older entry of the queue is at least as far along
              if (distance[f] > distance[e] && (entry_state[e] == ST_FETCH || fetched[e])) begin
                older_fetched_first : assert (fetched[f]);
              end
            end
          end
        end
      end
    end

    // RING INVARIANTS
    logic [NUM_JOBS-1:0] requested;
    logic [NUM_JOBS-1:0] first_beat_done;
    logic [NUM_JOBS-1:0] reserved;
    logic [RING_SLOTS-1:0] expected_pending[NUM_QUEUES];
    logic [RING_SLOTS-1:0] unrequested_slots[NUM_QUEUES];
    ring_idx_t unrequested[NUM_QUEUES];
    ring_idx_t unreserved[NUM_QUEUES];
    logic [NUM_QUEUES-1:0] reserved_to_request;
    logic writer_reserved;

    always_comb begin
      writer_reserved = (write_state >= W_ADDR_LOW);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        expected_pending[q] = '0;
        unrequested_slots[q] = '0;
        unrequested[q] = '0;
        unreserved[q] = '0;
        reserved_to_request[q] = writer_reserved && (write_state <= W_REQUEST) &&
            (u_qm.u_cpl.queue == queue_t'(q));
      end
      for (int e = 0; e < NUM_JOBS; e++) begin
        requested[e] = fetched[e] || (entry_state[e] == ST_FETCH && fetch_state == F_DATA);
        first_beat_done[e] = (entry_state[e] == ST_WRITE) &&
            !(write_state != W_IDLE && write_state != W_WORD_HIGH && u_qm.u_cpl.entry == job_t'(e));
        reserved[e] = (entry_state[e] == ST_WRITE) &&
            !(u_qm.u_cpl.entry == job_t'(e) && (write_state == W_ENTRY || write_state == W_QUEUE));
        if (live[e] && requested[e] && !first_beat_done[e]) begin
          expected_pending[u_qm.entry_queue[e]][u_qm.entry_slot[e]] = 1'b1;
        end
        if (live[e] && !requested[e]) begin
          unrequested_slots[u_qm.entry_queue[e]][u_qm.entry_slot[e]] = 1'b1;
          unrequested[u_qm.entry_queue[e]] = unrequested[u_qm.entry_queue[e]] + ring_idx_t'(1);
        end
        if (live[e] && !reserved[e]) begin
          unreserved[u_qm.entry_queue[e]] = unreserved[u_qm.entry_queue[e]] + ring_idx_t'(1);
        end
      end
    end

    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_ring_queue
      always_comb begin
        if (rst_n) begin
          queue_clean : assert (clean[q] && excused[q] == '0);
          fetch_next_slot : assert (fetch_next[q] == u_qm.u_queues.sq_fetch[q] - unrequested[q]);
          pending_slots : assert ((pending[q] & expected_pending[q]) == expected_pending[q]);
          if (u_qm.u_queues.cpl_error[q]) begin
            // Jobs skipped after a completion error leave their slots pending
            stale_pending :
            assert ((pending[q] & unrequested_slots[q]) == '0 && u_qm.u_queues.error[q]);
          end else begin
            pending_exact : assert (pending[q] == expected_pending[q]);
            cq_tail_slot :
            assert (u_qm.u_queues.cq_tail[q] == u_qm.u_queues.sq_fetch[q] - unreserved[q]);
          end
          cpl_next_tail :
          assert (cpl_next[q] == u_qm.u_queues.cq_tail[q] - ring_idx_t'(reserved_to_request[q]));
          cpl_phase_tail :
          assert (cpl_phase[q] == (u_qm.u_queues.phase[q] ^
                                   (reserved_to_request[q] && u_qm.u_queues.cq_tail[q] == '0)));
        end
      end
    end

    for (genvar e = 0; e < NUM_JOBS; e++) begin : g_entry_slot
      ring_idx_t next_slot;

      assign next_slot = u_qm.u_queues.sq_fetch[u_qm.entry_queue[e]];

      always_comb begin
        if (rst_n && live[e]) begin
          entry_slot_order : assert (u_qm.entry_slot[e] == next_slot - ring_idx_t'(distance[e]));
        end
      end
    end

    // Descriptor and completion addresses
    queue_t fetch_queue;
    queue_t write_queue;
    ring_idx_t fetch_slot;
    ring_idx_t write_tail;

    assign fetch_queue = u_qm.u_fetch.queue;
    assign write_queue = u_qm.u_cpl.queue;
    assign fetch_slot  = u_qm.u_fetch.slot;
    assign write_tail  = u_qm.u_cpl.tail;

    always_comb begin
      if (rst_n) begin
        if (fetch_state != F_IDLE) begin
          fetch_entry_slot : assert (fetch_slot == u_qm.entry_slot[u_qm.u_fetch.entry]);
        end
        if (fetch_state == F_ADDR_HIGH) begin
          fetch_address_low :
          assert ({u_qm.u_fetch.addr_carry, u_qm.u_fetch.addr_low} ==
                  {1'b0, SQ_BASE[fetch_queue][17:6]} + 13'(fetch_slot));
          fetch_address_high : assert (u_qm.u_fetch.base_high == SQ_BASE[fetch_queue][63:18]);
        end
        if (fetch_state == F_REQUEST || fetch_state == F_DATA) begin
          fetch_address :
          assert (desc_rd.req_addr == SQ_BASE[fetch_queue] + 64'(fetch_slot) * 64'd64);
        end

        if (write_state != W_IDLE && write_state != W_ENTRY) begin
          writer_slot : assert (u_qm.u_cpl.slot == u_qm.entry_slot[u_qm.u_cpl.entry]);
        end
        if (writer_reserved) begin
          writer_base : assert (u_qm.u_cpl.base == CQ_BASE[write_queue][63:4]);
          writer_index : assert (write_tail == u_qm.u_cpl.slot);
          writer_head : assert (u_qm.u_cpl.head_after == u_qm.u_cpl.slot + ring_idx_t'(1));
        end
        if (writer_reserved && write_state <= W_REQUEST) begin
          writer_tail : assert (write_tail == cpl_next[write_queue]);
          writer_phase : assert (u_qm.u_cpl.tail_phase == cpl_phase[write_queue]);
        end
        if (write_state == W_ADDR_HIGH) begin
          writer_address_low :
          assert ({u_qm.u_cpl.addr_carry, u_qm.u_cpl.addr_low} ==
                  {1'b0, u_qm.u_cpl.base[15:4]} + 13'(write_tail));
        end
        if (write_state >= W_REQUEST) begin
          writer_address :
          assert (cpl_wr.req_addr == CQ_BASE[write_queue] + 64'(write_tail) * 64'd16);
        end
        if (write_beats) begin
          writer_request :
          assert (cpl_queue == write_queue && cpl_index == write_tail && cpl_clean &&
                  cpl_phase_expected == u_qm.u_cpl.tail_phase);
        end
      end
    end
  end

endmodule
