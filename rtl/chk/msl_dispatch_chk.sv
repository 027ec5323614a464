// Handshake, staging-port and ordering checks for msl_dispatch
module msl_dispatch_chk
  import msl_pkg::*;
  import msl_dispatch_pkg::*;
#(
    parameter int unsigned NUM_CONTEXTS = MAX_CONTEXTS
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 scrub_done,
    input logic                 fn_valid,
    input logic [NUM_FUNCS-1:0] fn_funcs,
    input logic                 fn_all,
    input logic                 fn_ack,

    input logic    job_valid,
    input logic    job_ready,
    input job_t    job_tag,
    input func_t   job_func,
    input logic    end_valid,
    input logic    end_ready,
    input job_t    end_tag,
    input status_e end_status,

    input logic         rd_req_valid,
    input logic         rd_req_ready,
    input addr_t        rd_req_addr,
    input field_bytes_t rd_req_bytes,
    input axi_id_t      rd_req_id,
    input logic         rd_req_raw,

    input logic           wr_req_valid,
    input logic           wr_req_ready,
    input addr_t          wr_req_addr,
    input axi_id_t        wr_req_id,
    input logic           wr_req_raw,
    input logic           wr_data_valid,
    input logic           wr_data_ready,
    input logic    [63:0] wr_data,

    input logic cp_valid,
    input logic cp_ready,
    input logic rsv_valid,
    input logic rsv_ready,
    input logic ld_valid,
    input logic ld_ready,

    input logic                       stage_wr_valid,
    input engine_t                    stage_wr_engine,
    input logic                       stage_wr_ctx,
    input logic                       unl_rd_valid,
    input engine_t                    unl_rd_engine,
    input logic                       unl_rd_ctx,
    input logic    [NUM_CONTEXTS-1:0] ctx_running,
    input logic    [NUM_CONTEXTS-1:0] ctx_zeroize,
    input logic    [NUM_CONTEXTS-1:0] ctx_ready,
    input logic    [NUM_CONTEXTS-1:0] ctx_abort,
    input logic    [NUM_CONTEXTS-1:0] ctx_free,
    input djob_t                      ctx_job        [NUM_CONTEXTS],
    input func_t                      rd_req_func,
    input func_t                      wr_req_func,
    input logic                       decode_busy,
    input job_t                       decode_tag,
    input logic    [    NUM_JOBS-1:0] queue_used,
    input djob_t                      queue_job      [    NUM_JOBS],
    input logic                       stage_busy,
    input job_t                       stage_tag,
    input logic                       out_valid
);

  // FUNCTIONS OF THE SET
  logic [NUM_FUNCS-1:0] in_set;

  assign in_set = fn_all ? '1 : fn_funcs;

  // JOBS IN FLIGHT, BY TAG
  // A job leaves on its end or when a reset set that holds its function starts.
  logic [NUM_JOBS-1:0] live;
  func_t live_func[NUM_JOBS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      for (int t = 0; t < NUM_JOBS; t++) begin
        if (fn_valid && in_set[live_func[t]]) live[t] <= 1'b0;
      end
      if (end_valid && end_ready) live[end_tag] <= 1'b0;
      if (job_valid && job_ready) begin
        live[job_tag] <= 1'b1;
        live_func[job_tag] <= job_func;
      end
    end
  end

  // CONTEXTS THAT HOLD A JOB
  // A context holds a job only once it has been free since reset. During the
  // scrub after reset its job field is zero, which names the PF but no job.
  logic [NUM_CONTEXTS-1:0] ctx_assignable;

  always_ff @(posedge clk) begin
    if (!rst_n) ctx_assignable <= '0;
    else ctx_assignable <= ctx_assignable | ctx_free;
  end

  // Every live job is held by decode, the queue, the stager, a context or the
  // end register, so none is lost on its way to its end
  logic [NUM_JOBS-1:0] held;

  always_comb begin
    held = '0;
    if (decode_busy) held[decode_tag] = 1'b1;
    for (int i = 0; i < NUM_JOBS; i++) begin
      if (queue_used[i]) held[queue_job[i].tag] = 1'b1;
    end
    if (stage_busy) held[stage_tag] = 1'b1;
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      if (!ctx_free[i] && ctx_assignable[i]) held[ctx_job[i].tag] = 1'b1;
    end
    if (out_valid) held[end_tag] = 1'b1;
  end

  live_job_held :
  assert property (@(posedge clk) disable iff (!rst_n) (live & ~held) == '0);

  end_of_live_job :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> live[end_tag]);

  no_job_before_scrub :
  assert property (@(posedge clk) disable iff (!rst_n) !scrub_done |-> !job_ready);

  // An end is withdrawn only when a function reset drops its job
  end_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && !end_ready && !fn_valid |=> end_valid && $stable(
      end_tag
  ) && $stable(
      end_status
  ));

  read_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_bytes
  ) && $stable(
      rd_req_id
  ));

  read_request_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> (rd_req_id != AXI_ID_QM) && (rd_req_id <= KEY_LOAD_ID) && !rd_req_raw);

  write_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req_addr
  ) && $stable(
      wr_req_id
  ));

  write_request_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> (wr_req_id != AXI_ID_QM) && (wr_req_id < KEY_LOAD_ID) && !wr_req_raw);

  write_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      wr_data
  ));

  copy_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) cp_valid && !cp_ready |=> cp_valid);

  reserve_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_valid && !rsv_ready |=> rsv_valid);

  load_word_held :
  assert property (@(posedge clk) disable iff (!rst_n) ld_valid && !ld_ready |=> ld_valid);

  ack_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) fn_ack |-> fn_valid);

  // ONE ACK PER SET
  logic                 fn_valid_q;
  logic                 fn_acked;
  logic [NUM_FUNCS-1:0] in_set_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fn_valid_q <= 1'b0;
      fn_acked   <= 1'b0;
      in_set_q   <= '0;
    end else begin
      fn_valid_q <= fn_valid;
      in_set_q   <= in_set;
      if (!fn_valid) fn_acked <= 1'b0;
      else if (fn_ack) fn_acked <= 1'b1;
    end
  end

  ack_once_per_set :
  assert property (@(posedge clk) disable iff (!rst_n) fn_ack |-> !fn_acked);

  set_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fn_valid && fn_valid_q |-> (in_set == in_set_q));

  // NOTHING OF THE SET AT THE ACK
  // Every context that held a job of the set has been zeroized and freed,
  // and no request of the set is still offered to the DMA.
  for (genvar i = 0; i < NUM_CONTEXTS; i++) begin : g_set_ctx
    context_of_set_freed :
    assert property (@(posedge clk) disable iff (!rst_n)
        fn_ack |-> ctx_free[i] || !ctx_assignable[i] || !in_set[ctx_job[i].func]);
  end

  no_read_of_set_at_ack :
  assert property (@(posedge clk) disable iff (!rst_n) fn_ack |-> !(rd_req_valid && in_set[rd_req_func]));

  no_write_of_set_at_ack :
  assert property (@(posedge clk) disable iff (!rst_n) fn_ack |-> !(wr_req_valid && in_set[wr_req_func]));

  // The staging port never touches the context that the engine runs
  logic stage_target_running;
  logic unload_target_running;

  always_comb begin
    stage_target_running  = 1'b0;
    unload_target_running = 1'b0;
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      if ({stage_wr_engine, stage_wr_ctx} == ctx_index_t'(i)) stage_target_running = ctx_running[i];
      if ({unl_rd_engine, unl_rd_ctx} == ctx_index_t'(i)) unload_target_running = ctx_running[i];
    end
  end

  staging_write_idle_context :
  assert property (@(posedge clk) disable iff (!rst_n) stage_wr_valid |-> !stage_target_running);

  unload_read_idle_context :
  assert property (@(posedge clk) disable iff (!rst_n) unl_rd_valid |-> !unload_target_running);

  for (genvar i = 0; i < NUM_CONTEXTS; i++) begin : g_ctx
    zeroize_idle_context :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_zeroize[i] |-> !ctx_running[i]);

    // The engine raises busy with its start pulse, so ready may overlap it for one cycle
    ready_dropped_at_start :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_ready[i] && ctx_running[i] |=> !ctx_ready[i]);

    abort_only_running :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_abort[i] |-> ctx_running[i]);
  end

endmodule

bind msl_dispatch msl_dispatch_chk #(
    .NUM_CONTEXTS(NUM_CONTEXTS)
) u_msl_dispatch_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .scrub_done     (scrub_done),
    .fn_valid       (fnrst.valid),
    .fn_funcs       (fnrst.funcs),
    .fn_all         (fnrst.all),
    .fn_ack         (fnrst.ack),
    .job_valid      (job.job_valid),
    .job_ready      (job.job_ready),
    .job_tag        (job.job_tag),
    .job_func       (job.job_func),
    .end_valid      (job.end_valid),
    .end_ready      (job.end_ready),
    .end_tag        (job.end_tag),
    .end_status     (job.end_status),
    .rd_req_valid   (stage_rd.req_valid),
    .rd_req_ready   (stage_rd.req_ready),
    .rd_req_addr    (stage_rd.req_addr),
    .rd_req_bytes   (stage_rd.req_bytes),
    .rd_req_id      (stage_rd.req_id),
    .rd_req_raw     (stage_rd.req_raw),
    .wr_req_valid   (unload_wr.req_valid),
    .wr_req_ready   (unload_wr.req_ready),
    .wr_req_addr    (unload_wr.req_addr),
    .wr_req_id      (unload_wr.req_id),
    .wr_req_raw     (unload_wr.req_raw),
    .wr_data_valid  (unload_wr.data_valid),
    .wr_data_ready  (unload_wr.data_ready),
    .wr_data        (unload_wr.data),
    .cp_valid       (key.cp_valid),
    .cp_ready       (key.cp_ready),
    .rsv_valid      (key.rsv_valid),
    .rsv_ready      (key.rsv_ready),
    .ld_valid       (key.ld_valid),
    .ld_ready       (key.ld_ready),
    .stage_wr_valid (stage_wr_valid),
    .stage_wr_engine(stage_wr_engine),
    .stage_wr_ctx   (stage_wr_ctx),
    .unl_rd_valid   (unl_rd_valid),
    .unl_rd_engine  (unl_rd_engine),
    .unl_rd_ctx     (unl_rd_ctx),
    .ctx_running    (ctx_running),
    .ctx_zeroize    (ctx_zeroize),
    .ctx_ready      (ctx_ready),
    .ctx_abort      (ctx_abort),
    .ctx_free       (ctx_free),
    .ctx_job        (ctx_job),
    .rd_req_func    (stage_rd.req_func),
    .wr_req_func    (unload_wr.req_func),
    .decode_busy    (u_decode.state != u_decode.D_IDLE),
    .decode_tag     (u_decode.tag),
    .queue_used     (u_queue.entry_used),
    .queue_job      (u_queue.entry_job),
    .stage_busy     (u_stage.state != u_stage.S_IDLE),
    .stage_tag      (u_stage.job.tag),
    .out_valid      (out_valid)
);
