// Register block with one 4 KiB page per function and the function reset bus
module msl_regs
  import msl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTER SLAVE, AXI4-LITE
    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input  logic [               2:0] s_axil_awprot,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    input  logic [AXIL_DATA_BITS-1:0] s_axil_wdata,
    input  logic [               3:0] s_axil_wstrb,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    output logic [               1:0] s_axil_bresp,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_araddr,
    input  logic [               2:0] s_axil_arprot,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,
    output logic [AXIL_DATA_BITS-1:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp,

    // ENDPOINT
    input  logic [NUM_FUNCS-1:0] flr_req,
    output logic [NUM_FUNCS-1:0] flr_done,
    input  logic [NUM_FUNCS-1:0] func_enable,
    input  logic                 tamper,
    input  logic                 scrub_done,

    // QUEUE MANAGER
    msl_qcfg_if.regs qcfg,

    // FUNCTION RESET BUS
    msl_fnrst_if.source fnrst_qm,
    msl_fnrst_if.source fnrst_dma,
    msl_fnrst_if.source fnrst_dispatch,
    msl_fnrst_if.source fnrst_key,

    // KEY STORE
    output logic                      key_cmd_valid,
    output logic                      key_cmd_all,
    output slot_t                     key_cmd_slot,
    input  logic                      key_busy,
    input  logic      [NUM_SLOTS-1:0] slot_valid,
    input  logic      [NUM_SLOTS-1:0] slot_loading,
    input  key_type_t                 slot_type    [NUM_SLOTS],
    input  logic      [         15:0] slot_gen     [NUM_SLOTS]
);

  localparam logic [31:0] BLOCK_ID = 32'h4D53_4C01;
  localparam logic [4:0] FUNC_CAP_RESET = 5'd16;

  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_QUEUE,
    KIND_BIND,
    KIND_FUNC_CAP,
    KIND_KEY_CMD,
    KIND_KEY_BUSY,
    KIND_SLOT_STATUS,
    KIND_GLOBAL
  } reg_kind_e;

  // REGISTER STATE
  logic      [          31:6] sq_base_lo     [NUM_QUEUES];
  logic      [          31:0] sq_base_hi     [NUM_QUEUES];
  logic      [          31:4] cq_base_lo     [NUM_QUEUES];
  logic      [          31:0] cq_base_hi     [NUM_QUEUES];
  logic      [           3:0] log2_size      [NUM_QUEUES];
  logic      [NUM_QUEUES-1:0] enable;
  logic      [NUM_QUEUES-1:0] irq_enable;
  ring_idx_t                  sq_tail        [NUM_QUEUES];
  ring_idx_t                  cq_head        [NUM_QUEUES];
  logic      [NUM_QUEUES-1:0] cfg_ignored;
  logic      [NUM_QUEUES-1:0] doorbell_error;
  func_t                      bind_func      [NUM_QUEUES];
  logic      [           7:0] weight         [NUM_QUEUES];
  logic      [           3:0] queue_cap      [NUM_QUEUES];
  logic      [           4:0] func_cap       [ NUM_FUNCS];

  // Protection bits and byte offsets carry nothing for this block
  logic                       unused_bits;
  assign unused_bits = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // FUNCTION RESET
  logic                 start_set;
  logic                 set_all;
  logic [NUM_FUNCS-1:0] set_flr;
  logic [NUM_FUNCS-1:0] page_blocked;
  logic [NUM_FUNCS-1:0] fetch_enable;
  logic [NUM_FUNCS-1:0] flr_waiting;

  msl_regs_fnrst u_fnrst (
      .clk           (clk),
      .rst_n         (rst_n),
      .flr_req       (flr_req),
      .flr_done      (flr_done),
      .func_enable   (func_enable),
      .fnrst_qm      (fnrst_qm),
      .fnrst_dma     (fnrst_dma),
      .fnrst_dispatch(fnrst_dispatch),
      .fnrst_key     (fnrst_key),
      .start_set     (start_set),
      .set_all       (set_all),
      .set_flr       (set_flr),
      .page_blocked  (page_blocked),
      .fetch_enable  (fetch_enable),
      .flr_waiting   (flr_waiting)
  );

  // Address decode shared by the read and write paths
  function automatic reg_kind_e decode_kind(input logic [AXIL_ADDR_BITS-1:2] addr);
    logic [11:2] offset;
    logic        pf_page;
    offset  = addr[11:2];
    pf_page = (addr[17:12] == '0);
    if (offset[11] == 1'b0) return KIND_QUEUE;
    if (offset[11:2] == 10'h3C0 || offset[11:2] == 10'h3C1) return KIND_GLOBAL;
    if (!pf_page) return KIND_NONE;
    if (offset[11:8] == 4'h8) return KIND_BIND;
    if (offset[11:8] == 4'h9) return KIND_FUNC_CAP;
    if (offset[11:2] == 10'h280) return KIND_KEY_CMD;
    if (offset[11:2] == 10'h281) return KIND_KEY_BUSY;
    if (offset[11:7] == 5'b10101) return KIND_SLOT_STATUS;
    return KIND_NONE;
  endfunction

  // WRITE CHANNELS
  logic                      aw_full;
  logic [AXIL_ADDR_BITS-1:2] aw_addr;
  logic                      w_full;
  logic [AXIL_DATA_BITS-1:0] w_data;
  logic [               3:0] w_strb;
  logic                      write_started;
  logic                      write_start;
  logic                      bvalid;

  assign s_axil_awready = rst_n && !aw_full;
  assign s_axil_wready  = rst_n && !w_full;
  assign s_axil_bvalid  = rst_n && bvalid;
  assign s_axil_bresp   = AXI_RESP_OKAY;
  assign write_start    = aw_full && w_full && !write_started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full       <= 1'b0;
      w_full        <= 1'b0;
      write_started <= 1'b0;
    end else if (bvalid && s_axil_bready) begin
      aw_full       <= 1'b0;
      w_full        <= 1'b0;
      write_started <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_full <= 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_full <= 1'b1;
      if (write_start) write_started <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_addr <= s_axil_awaddr[AXIL_ADDR_BITS-1:2];
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  // WRITE DECODE
  logic                           dec_valid;
  reg_kind_e                      dec_kind;
  func_t                          dec_page;
  logic      [               5:0] dec_index;
  logic      [               2:0] dec_reg;
  logic      [AXIL_DATA_BITS-1:0] dec_data;
  logic                           dec_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
    end else begin
      dec_valid <= write_start;
    end
  end

  always_ff @(posedge clk) begin
    if (write_start) begin
      dec_kind <= decode_kind(aw_addr);
      dec_page <= aw_addr[17:12];
      dec_reg  <= aw_addr[4:2];
      dec_data <= w_data;
      if (aw_addr[11] == 1'b0) begin
        dec_index <= aw_addr[10:5];
        dec_live  <= (w_strb == 4'hF) && (bind_func[aw_addr[10:5]] == aw_addr[17:12]);
      end else begin
        dec_index <= aw_addr[7:2];
        dec_live  <= (w_strb == 4'hF);
      end
    end
  end

  // WRITE APPLY
  logic                  apply;
  logic [NUM_QUEUES-1:0] queue_write;
  logic [NUM_QUEUES-1:0] bind_write;
  logic [NUM_QUEUES-1:0] clear_block;
  logic                  clear_pf;

  assign apply    = dec_valid && dec_live && !page_blocked[dec_page];
  assign clear_pf = start_set && set_all;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_write[q] = apply && (dec_kind == KIND_QUEUE) && (dec_index == 6'(q));
      bind_write[q]  = apply && (dec_kind == KIND_BIND) && (dec_index == 6'(q));
      clear_block[q] = start_set && set_flr[bind_func[q]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
    end else if (dec_valid) begin
      bvalid <= 1'b1;
    end else if (s_axil_bready) begin
      bvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_pf) begin
      for (int f = 0; f < NUM_FUNCS; f++) func_cap[f] <= FUNC_CAP_RESET;
    end else if (apply && dec_kind == KIND_FUNC_CAP) begin
      func_cap[dec_index] <= dec_data[4:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_cmd_valid <= 1'b0;
      key_cmd_all   <= 1'b0;
      key_cmd_slot  <= '0;
    end else begin
      key_cmd_valid <= apply && (dec_kind == KIND_KEY_CMD) && (dec_data[8] || dec_data[9]);
      key_cmd_all   <= dec_data[9];
      key_cmd_slot  <= dec_data[SLOT_BITS-1:0];
    end
  end

  // QUEUE BLOCKS
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    msl_regs_qblock u_qblock (
        .clk             (clk),
        .rst_n           (rst_n),
        .write_valid     (queue_write[q]),
        .write_reg       (dec_reg),
        .write_data      (dec_data),
        .bind_write_valid(bind_write[q]),
        .clear_block     (clear_block[q]),
        .clear_bind      (clear_pf),
        .qm_idle         (qcfg.idle[q]),
        .sq_base_lo      (sq_base_lo[q]),
        .sq_base_hi      (sq_base_hi[q]),
        .cq_base_lo      (cq_base_lo[q]),
        .cq_base_hi      (cq_base_hi[q]),
        .log2_size       (log2_size[q]),
        .enable          (enable[q]),
        .irq_enable      (irq_enable[q]),
        .sq_tail         (sq_tail[q]),
        .cq_head         (cq_head[q]),
        .cfg_ignored     (cfg_ignored[q]),
        .doorbell_error  (doorbell_error[q]),
        .bind_func       (bind_func[q]),
        .weight          (weight[q]),
        .queue_cap       (queue_cap[q]),
        .ring_reset      (qcfg.ring_reset[q]),
        .tail_error      (qcfg.tail_error[q])
    );

    assign qcfg.sq_base[q]   = {sq_base_hi[q], sq_base_lo[q], 6'b0};
    assign qcfg.cq_base[q]   = {cq_base_hi[q], cq_base_lo[q], 4'b0};
    assign qcfg.log2_size[q] = log2_size[q];
    assign qcfg.bind_func[q] = bind_func[q];
    assign qcfg.weight[q]    = weight[q];
    assign qcfg.queue_cap[q] = {1'b0, queue_cap[q]};
    assign qcfg.sq_tail[q]   = sq_tail[q];
    assign qcfg.cq_head[q]   = cq_head[q];
  end

  assign qcfg.enable      = enable;
  assign qcfg.irq_enable  = irq_enable;
  assign qcfg.func_cap    = func_cap;
  assign qcfg.func_enable = fetch_enable;
  assign qcfg.flr_waiting = flr_waiting;

  // READ CHANNELS
  logic                      ar_full;
  logic [AXIL_ADDR_BITS-1:2] ar_addr;
  logic                      read_started;
  logic                      read_start;
  logic                      rvalid;

  assign s_axil_arready = rst_n && !ar_full;
  assign s_axil_rvalid  = rst_n && rvalid;
  assign s_axil_rresp   = AXI_RESP_OKAY;
  assign read_start     = ar_full && !read_started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full      <= 1'b0;
      read_started <= 1'b0;
    end else if (rvalid && s_axil_rready) begin
      ar_full      <= 1'b0;
      read_started <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) ar_full <= 1'b1;
      if (read_start) read_started <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) ar_addr <= s_axil_araddr[AXIL_ADDR_BITS-1:2];
  end

  // READ SELECT
  logic [31:0] queue_word [NUM_QUEUES];
  logic [31:0] status_word[NUM_QUEUES];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      status_word[q] = {
        qcfg.dropped[q],
        3'b0,
        qcfg.cpl_error[q],
        doorbell_error[q],
        cfg_ignored[q],
        qcfg.error[q] || doorbell_error[q],
        qcfg.idle[q],
        4'b0,
        qcfg.sq_head[q]
      };
      case (ar_addr[4:2])
        3'd0:    queue_word[q] = {sq_base_lo[q], 6'b0};
        3'd1:    queue_word[q] = sq_base_hi[q];
        3'd2:    queue_word[q] = {cq_base_lo[q], 4'b0};
        3'd3:    queue_word[q] = cq_base_hi[q];
        3'd4:    queue_word[q] = {22'b0, irq_enable[q], enable[q], 4'b0, log2_size[q]};
        3'd5:    queue_word[q] = {20'b0, sq_tail[q]};
        3'd6:    queue_word[q] = {20'b0, cq_head[q]};
        default: queue_word[q] = status_word[q];
      endcase
    end
  end

  logic             sel_valid;
  reg_kind_e        sel_kind;
  func_t            sel_page;
  logic             sel_live;
  logic             sel_id;
  logic      [31:0] sel_queue_word;
  logic      [31:0] sel_pf_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
    end else begin
      sel_valid <= read_start;
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      sel_kind       <= decode_kind(ar_addr);
      sel_page       <= ar_addr[17:12];
      sel_live       <= (bind_func[ar_addr[10:5]] == ar_addr[17:12]);
      sel_id         <= (ar_addr[2] == 1'b0);
      sel_queue_word <= queue_word[ar_addr[10:5]];
      case (decode_kind(
          ar_addr
      ))
        KIND_BIND: begin
          sel_pf_word <= {
            12'b0, queue_cap[ar_addr[7:2]], weight[ar_addr[7:2]], 2'b0, bind_func[ar_addr[7:2]]
          };
        end
        KIND_FUNC_CAP: sel_pf_word <= {27'b0, func_cap[ar_addr[7:2]]};
        KIND_KEY_BUSY: sel_pf_word <= {31'b0, key_busy};
        KIND_SLOT_STATUS: begin
          sel_pf_word <= {
            slot_gen[ar_addr[6:2]],
            8'b0,
            slot_type[ar_addr[6:2]],
            2'b0,
            slot_loading[ar_addr[6:2]],
            slot_valid[ar_addr[6:2]]
          };
        end
        default:       sel_pf_word <= '0;
      endcase
    end
  end

  // READ DATA
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
    end else if (sel_valid) begin
      rvalid <= 1'b1;
    end else if (s_axil_rready) begin
      rvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_valid) begin
      if (page_blocked[sel_page]) begin
        s_axil_rdata <= '0;
      end else begin
        case (sel_kind)
          KIND_QUEUE: s_axil_rdata <= sel_live ? sel_queue_word : '0;
          KIND_GLOBAL: begin
            s_axil_rdata <= sel_id ? BLOCK_ID : {29'b0, func_enable[sel_page], tamper, scrub_done};
          end
          KIND_BIND, KIND_FUNC_CAP, KIND_KEY_BUSY, KIND_SLOT_STATUS: s_axil_rdata <= sel_pf_word;
          default: s_axil_rdata <= '0;
        endcase
      end
    end
  end

endmodule
