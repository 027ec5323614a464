// Queue manager against free models of the register block, the DMA and the dispatcher
module msl_qm_formal
  import msl_pkg::*;
#(
    parameter bit PROGRESS = 1'b0  // no resets or tamper, and bounded memory and dispatcher waits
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

endmodule
