// Configuration registers of one queue pair and its binding
module msl_regs_qblock
  import msl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // QUEUE BLOCK WRITE, CHECKED FOR PAGE, STROBES AND RESET
    input logic                      write_valid,
    input logic [               2:0] write_reg,
    input logic [AXIL_DATA_BITS-1:0] write_data,

    // QUEUE_BIND WRITE FROM THE PF PAGE
    input logic bind_write_valid,

    // RESETS
    input logic clear_block,  // function reset of the bound function
    input logic clear_bind,   // PF function reset

    // QUEUE MANAGER STATE
    input logic qm_idle,

    // REGISTER VALUES
    output logic      [31:6] sq_base_lo,
    output logic      [31:0] sq_base_hi,
    output logic      [31:4] cq_base_lo,
    output logic      [31:0] cq_base_hi,
    output logic      [ 3:0] log2_size,
    output logic             enable,
    output logic             irq_enable,
    output ring_idx_t        sq_tail,
    output ring_idx_t        cq_head,
    output logic             cfg_ignored,
    output logic             doorbell_error,
    output func_t            bind_func,
    output logic      [ 7:0] weight,
    output logic      [ 3:0] queue_cap,

    // PULSES TO THE QUEUE MANAGER
    output logic ring_reset,
    output logic tail_error
);

  localparam logic [2:0] REG_SQ_BASE_LO = 3'd0;
  localparam logic [2:0] REG_SQ_BASE_HI = 3'd1;
  localparam logic [2:0] REG_CQ_BASE_LO = 3'd2;
  localparam logic [2:0] REG_CQ_BASE_HI = 3'd3;
  localparam logic [2:0] REG_CONFIG = 3'd4;
  localparam logic [2:0] REG_SQ_TAIL = 3'd5;
  localparam logic [2:0] REG_CQ_HEAD = 3'd6;
  localparam logic [2:0] REG_STATUS = 3'd7;

  localparam int unsigned STATUS_CFG_IGNORED = 18;
  localparam logic [7:0] WEIGHT_RESET = 8'd1;
  localparam logic [3:0] QUEUE_CAP_RESET = 4'd4;

  logic            quiet;  // disabled and IDLE, so base, size and binding may change
  logic      [3:0] new_log2;
  logic            log2_legal;
  logic            config_accept;
  ring_idx_t       doorbell;
  ring_idx_t       out_of_range_bits;
  logic            doorbell_bad;
  logic            differs;
  logic            bind_differs;

  assign quiet = !enable && qm_idle;
  assign new_log2 = write_data[3:0];
  assign log2_legal = (new_log2 >= 4'(MIN_LOG2_SIZE)) && (new_log2 <= 4'(MAX_LOG2_SIZE));
  assign config_accept = quiet && log2_legal;
  assign doorbell = write_data[RING_IDX_BITS-1:0];
  assign out_of_range_bits = doorbell & ({RING_IDX_BITS{1'b1}} << log2_size);
  assign doorbell_bad = (out_of_range_bits != '0);
  assign bind_differs = (write_data[FUNC_BITS-1:0] != bind_func);

  // Ignored part of a base or CONFIG write. A size outside the legal range
  // is refused in every state, so it sets CFG_IGNORED even when it equals
  // the current size.
  always_comb begin
    case (write_reg)
      REG_SQ_BASE_LO: differs = (write_data[31:6] != sq_base_lo);
      REG_SQ_BASE_HI: differs = (write_data != sq_base_hi);
      REG_CQ_BASE_LO: differs = (write_data[31:4] != cq_base_lo);
      REG_CQ_BASE_HI: differs = (write_data != cq_base_hi);
      REG_CONFIG:     differs = (new_log2 != log2_size);
      default:        differs = 1'b0;
    endcase
  end

  // QUEUE BLOCK
  always_ff @(posedge clk) begin
    if (!rst_n || clear_block) begin
      sq_base_lo     <= '0;
      sq_base_hi     <= '0;
      cq_base_lo     <= '0;
      cq_base_hi     <= '0;
      log2_size      <= '0;
      enable         <= 1'b0;
      irq_enable     <= 1'b0;
      sq_tail        <= '0;
      cq_head        <= '0;
      cfg_ignored    <= 1'b0;
      doorbell_error <= 1'b0;
      ring_reset     <= 1'b0;
      tail_error     <= 1'b0;
    end else begin
      ring_reset <= 1'b0;
      tail_error <= 1'b0;
      if (write_valid) begin
        case (write_reg)
          REG_SQ_BASE_LO, REG_SQ_BASE_HI, REG_CQ_BASE_LO, REG_CQ_BASE_HI: begin
            if (quiet) begin
              if (write_reg == REG_SQ_BASE_LO) sq_base_lo <= write_data[31:6];
              if (write_reg == REG_SQ_BASE_HI) sq_base_hi <= write_data;
              if (write_reg == REG_CQ_BASE_LO) cq_base_lo <= write_data[31:4];
              if (write_reg == REG_CQ_BASE_HI) cq_base_hi <= write_data;
            end else if (differs) begin
              cfg_ignored <= 1'b1;
            end
          end

          REG_CONFIG: begin
            enable     <= write_data[8];
            irq_enable <= write_data[9];
            if (config_accept) begin
              log2_size      <= new_log2;
              sq_tail        <= '0;
              cq_head        <= '0;
              doorbell_error <= 1'b0;
              ring_reset     <= 1'b1;
            end else if (!log2_legal || differs) begin
              cfg_ignored <= 1'b1;
            end
          end

          REG_SQ_TAIL, REG_CQ_HEAD: begin
            if (doorbell_bad) begin
              doorbell_error <= 1'b1;
              tail_error     <= 1'b1;
            end else if (write_reg == REG_SQ_TAIL) begin
              sq_tail <= doorbell;
            end else begin
              cq_head <= doorbell;
            end
          end

          REG_STATUS: begin
            if (write_data[STATUS_CFG_IGNORED]) cfg_ignored <= 1'b0;
          end

          default: ;
        endcase
      end

      // The binding lives in the PF page but flags the queue's own status
      if (bind_write_valid && !quiet && bind_differs) cfg_ignored <= 1'b1;
    end
  end

  // BINDING
  always_ff @(posedge clk) begin
    if (!rst_n || clear_bind) begin
      bind_func <= '0;
      weight    <= WEIGHT_RESET;
      queue_cap <= QUEUE_CAP_RESET;
    end else if (bind_write_valid) begin
      if (quiet) bind_func <= write_data[FUNC_BITS-1:0];
      weight    <= write_data[15:8];
      queue_cap <= write_data[19:16];
    end
  end

endmodule
