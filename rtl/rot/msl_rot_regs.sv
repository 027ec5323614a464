// Register front end of the root-of-trust build: descriptor, doorbell, completion, interrupt and window access
module msl_rot_regs
  import msl_pkg::*;
  import msl_rot_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTER SLAVE, AXI4-LITE
    input  logic                          s_axil_awvalid,
    output logic                          s_axil_awready,
    input  logic [ROT_AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input  logic                          s_axil_wvalid,
    output logic                          s_axil_wready,
    input  logic [    AXIL_DATA_BITS-1:0] s_axil_wdata,
    input  logic [                   3:0] s_axil_wstrb,
    output logic                          s_axil_bvalid,
    input  logic                          s_axil_bready,
    output logic [                   1:0] s_axil_bresp,
    input  logic                          s_axil_arvalid,
    output logic                          s_axil_arready,
    input  logic [ROT_AXIL_ADDR_BITS-1:0] s_axil_araddr,
    output logic                          s_axil_rvalid,
    input  logic                          s_axil_rready,
    output logic [    AXIL_DATA_BITS-1:0] s_axil_rdata,
    output logic [                   1:0] s_axil_rresp,

    // BLOCK STATE
    input logic tamper,
    input logic ready,
    input logic loading,

    // SLOTS
    input logic         [NUM_SLOTS-1:0] slot_valid,
    input key_type_t                    slot_type  [NUM_SLOTS],
    input load_result_e                 load_result[NUM_SLOTS],
    input status_e                      load_status[NUM_SLOTS],

    // WINDOW AND JOBS
    msl_rot_word_if.client window,
    msl_job_if.qm          job,

    output logic irq
);

  typedef enum logic [2:0] {
    A_IDLE,
    A_WIN_READ,
    A_WIN_WAIT,
    A_WIN_WRITE,
    A_DONE
  } a_state_e;

  // WRITE AND READ REQUESTS
  logic                              aw_full;
  logic                              w_full;
  logic                              ar_full;
  logic     [ROT_AXIL_ADDR_BITS-1:2] aw_addr;
  logic     [    AXIL_DATA_BITS-1:0] w_data;
  logic     [                   3:0] w_strb;
  logic     [ROT_AXIL_ADDR_BITS-1:2] ar_addr;
  logic                              bvalid;
  logic                              rvalid;
  a_state_e                          state;
  logic                              serving_write;
  logic     [ROT_AXIL_ADDR_BITS-1:2] access_addr;
  logic                              access_window;
  logic     [    REG_INDEX_BITS-1:0] access_index;

  assign s_axil_awready = rst_n && !aw_full;
  assign s_axil_wready  = rst_n && !w_full;
  assign s_axil_arready = rst_n && !ar_full;
  assign s_axil_bvalid  = rst_n && bvalid;
  assign s_axil_rvalid  = rst_n && rvalid;

  assign access_addr    = serving_write ? aw_addr : ar_addr;
  assign access_window  = access_addr[ROT_AXIL_ADDR_BITS-1];
  assign access_index   = access_addr[REG_INDEX_BITS+1:2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      w_full  <= 1'b0;
      ar_full <= 1'b0;
    end else begin
      if (bvalid && s_axil_bready) begin
        aw_full <= 1'b0;
        w_full  <= 1'b0;
      end else begin
        if (s_axil_awvalid && s_axil_awready) aw_full <= 1'b1;
        if (s_axil_wvalid && s_axil_wready) w_full <= 1'b1;
      end
      if (rvalid && s_axil_rready) ar_full <= 1'b0;
      else if (s_axil_arvalid && s_axil_arready) ar_full <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_addr <= s_axil_awaddr[ROT_AXIL_ADDR_BITS-1:2];
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
    if (s_axil_arvalid && s_axil_arready) ar_addr <= s_axil_araddr[ROT_AXIL_ADDR_BITS-1:2];
  end

  // JOB STATE
  logic    [31:0] desc_word   [DESC_WORDS];
  logic           busy;
  logic           done;
  logic           submitted;
  logic    [31:0] cpl_tag;
  status_e        cpl_status;
  logic           irq_enable;
  logic           irq_pending;
  logic           reg_write;
  logic           start_write;
  logic           refused;

  // Descriptor, doorbell and window writes are refused while a job is open
  assign reg_write = serving_write && !access_window;
  assign start_write = reg_write && (access_index == R_DOORBELL) && (w_strb == 4'hF) && w_data[0];
  assign refused = busy && (access_window || (access_index < R_DESC + REG_INDEX_BITS'(DESC_WORDS)) ||
      start_write);

  // ACCESS SEQUENCE
  // One access at a time, a waiting write before a waiting read. A window
  // write reads the word, merges the strobed bytes and writes it back.
  logic [63:0] window_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= A_IDLE;
      serving_write <= 1'b0;
      bvalid        <= 1'b0;
      rvalid        <= 1'b0;
      s_axil_bresp  <= AXI_RESP_OKAY;
      s_axil_rresp  <= AXI_RESP_OKAY;
      s_axil_rdata  <= '0;
      window_word   <= '0;
    end else begin
      if (bvalid && s_axil_bready) bvalid <= 1'b0;
      if (rvalid && s_axil_rready) rvalid <= 1'b0;

      case (state)
        A_IDLE: begin
          if (aw_full && w_full && !bvalid) begin
            serving_write <= 1'b1;
            state         <= A_WIN_READ;
          end else if (ar_full && !rvalid) begin
            serving_write <= 1'b0;
            state         <= A_WIN_READ;
          end
        end

        A_WIN_READ: begin
          if (serving_write && refused) begin
            s_axil_bresp <= AXI_RESP_SLVERR;
            bvalid       <= 1'b1;
            state        <= A_DONE;
          end else if (!access_window) begin
            if (serving_write) begin
              s_axil_bresp <= AXI_RESP_OKAY;
              bvalid       <= 1'b1;
            end else begin
              s_axil_rresp <= AXI_RESP_OKAY;
              s_axil_rdata <= reg_value(access_index);
              rvalid       <= 1'b1;
            end
            state <= A_DONE;
          end else if (window.req_ready) begin
            state <= A_WIN_WAIT;
          end
        end

        A_WIN_WAIT: begin
          if (window.rsp_valid) begin
            if (serving_write) begin
              window_word <= merge_half(window.rsp_data, w_data, w_strb, access_addr[2]);
              state       <= A_WIN_WRITE;
            end else begin
              s_axil_rresp <= AXI_RESP_OKAY;
              s_axil_rdata <= access_addr[2] ? window.rsp_data[63:32] : window.rsp_data[31:0];
              rvalid       <= 1'b1;
              state        <= A_DONE;
            end
          end
        end

        A_WIN_WRITE: begin
          if (window.req_ready) begin
            s_axil_bresp <= AXI_RESP_OKAY;
            bvalid       <= 1'b1;
            state        <= A_DONE;
          end
        end

        // the request registers clear as the response is taken
        A_DONE: state <= A_IDLE;

        default: state <= A_IDLE;
      endcase
    end
  end

  function automatic logic [63:0] merge_half(input logic [63:0] old_word, input logic [31:0] data,
                                             input logic [3:0] strobe, input logic upper);
    logic [63:0] result;
    result = old_word;
    for (int b = 0; b < 4; b++) begin
      if (strobe[b]) result[(upper?32 : 0)+b*8+:8] = data[b*8+:8];
    end
    return result;
  endfunction

  assign window.req_valid = ((state == A_WIN_READ) && access_window && !(serving_write && refused))
      || (state == A_WIN_WRITE);
  assign window.req_write = (state == A_WIN_WRITE);
  assign window.req_addr = access_addr[ROT_AXIL_ADDR_BITS-2:3];
  assign window.req_data = window_word;

  // REGISTER WRITES
  logic write_ok;
  logic end_seen;

  assign write_ok = (state == A_WIN_READ) && reg_write && !refused && (w_strb == 4'hF);
  assign end_seen = job.end_valid && job.end_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < DESC_WORDS; i++) desc_word[i] <= '0;
      busy        <= 1'b0;
      done        <= 1'b0;
      submitted   <= 1'b0;
      cpl_tag     <= '0;
      cpl_status  <= STS_SUCCESS;
      irq_enable  <= 1'b0;
      irq_pending <= 1'b0;
    end else begin
      if (write_ok) begin
        if (access_index < R_DESC + REG_INDEX_BITS'(DESC_WORDS))
          desc_word[access_index[3:0]] <= w_data;
        if (access_index == R_IRQ_ENABLE) irq_enable <= w_data[0];
        if ((access_index == R_IRQ_STATUS) && w_data[0]) irq_pending <= 1'b0;
        if (start_write) begin
          busy      <= 1'b1;
          done      <= 1'b0;
          submitted <= 1'b0;
        end
      end

      if (job.job_valid && job.job_ready) submitted <= 1'b1;

      // a completion in the cycle of a clear leaves the interrupt pending
      if (end_seen) begin
        busy        <= 1'b0;
        done        <= 1'b1;
        cpl_tag     <= desc_word[1];
        cpl_status  <= job.end_status;
        irq_pending <= 1'b1;
      end
    end
  end

  // JOB
  assign job.job_valid = busy && !submitted && ready;
  assign job.job_tag   = BUS_TAG;
  assign job.job_queue = '0;
  assign job.job_func  = BUS_FUNC;
  always_comb begin
    for (int i = 0; i < DESC_WORDS; i++) job.job_desc[32*i+:32] = desc_word[i];
  end
  assign job.end_ready = 1'b1;

  // INTERRUPT
  // Reset is synchronous and the flop still holds in the first cycle of
  // reset, so the output is gated with rst_n.
  logic irq_level;

  always_ff @(posedge clk) begin
    if (!rst_n) irq_level <= 1'b0;
    else irq_level <= irq_pending && irq_enable;
  end

  assign irq = rst_n && irq_level;

  // REGISTER READS
  function automatic logic [31:0] reg_value(input logic [REG_INDEX_BITS-1:0] index);
    logic [31:0] value;
    logic        any_error;
    value = '0;
    any_error = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if ((load_result[s] == LOAD_FUSE_ERR) || (load_result[s] == LOAD_REFUSED)) any_error = 1'b1;
    end
    if (index < R_DESC + REG_INDEX_BITS'(DESC_WORDS)) value = desc_word[index[3:0]];
    case (index)
      R_STATUS:      value = {27'h0, loading, tamper, ready, done, busy};
      R_IRQ_ENABLE:  value = {31'h0, irq_enable};
      R_IRQ_STATUS:  value = {31'h0, irq_pending};
      R_CPL_TAG:     value = cpl_tag;
      R_CPL_STATUS:  value = {24'h0, cpl_status};
      R_FUSE_STATUS: value = {30'h0, any_error, !loading};
      R_BLOCK_ID:    value = ROT_BLOCK_ID;
      default:       ;
    endcase
    if ((index >= R_SLOT_STATUS) && (index < R_SLOT_STATUS + REG_INDEX_BITS'(NUM_SLOTS))) begin
      value = {
        8'h0,
        load_status[index[SLOT_BITS-1:0]],
        6'h0,
        load_result[index[SLOT_BITS-1:0]],
        slot_type[index[SLOT_BITS-1:0]],
        3'h0,
        slot_valid[index[SLOT_BITS-1:0]]
      };
    end
    return value;
  endfunction

  logic unused_window_err;
  assign unused_window_err = ^{window.rsp_err, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

endmodule
