// Fuse loader: reads each slot's image header and loads the key through a KEY_LOAD job
module msl_rot_fuse
  import msl_pkg::*;
  import msl_rot_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tamper,
    input logic scrub_done,

    // FUSE PORT
    output logic              fuse_req_valid,
    input  logic              fuse_req_ready,
    output fuse_addr_t        fuse_req_addr,
    input  logic              fuse_rsp_valid,
    input  logic       [63:0] fuse_rsp_data,
    input  logic              fuse_rsp_err,

    // KEY MATERIAL READS OF THE STAGER
    msl_rot_word_if.server stage_fuse,

    // KEY_LOAD JOBS
    msl_job_if.qm job,

    // STATUS
    output logic         loading,
    output logic         done,
    output load_result_e result     [NUM_SLOTS],
    output status_e      load_status[NUM_SLOTS]
);

  typedef enum logic [2:0] {
    L_SCRUB,
    L_HEADER,
    L_HEADER_WAIT,
    L_JOB,
    L_END,
    L_NEXT,
    L_DONE
  } l_state_e;

  l_state_e        state;
  slot_t           slot;
  logic     [63:0] header;
  logic            tamper_seen;
  logic            header_req;

  // FUSE PORT SHARING
  // One request is outstanding at a time. The loader reads headers only
  // while no KEY_LOAD runs, so the two users never wait on each other long.
  // A request not taken stays with its user until fuse_req_ready, because
  // the fuse controller may already have started on it.
  logic            outstanding;
  logic            owner_stage;
  logic            held;
  logic            held_stage;
  logic            grant_header;
  logic            header_valid;
  logic            header_fire;
  logic            stage_fire;

  assign header_req = (state == L_HEADER) && !tamper_seen;
  assign grant_header = held ? !held_stage : header_req;
  assign fuse_req_valid = rst_n && !outstanding && (grant_header || stage_fuse.req_valid);
  assign fuse_req_addr = grant_header ? fuse_addr_t'(slot) : stage_fuse.req_addr;
  assign header_valid = fuse_req_valid && grant_header;
  assign header_fire = header_valid && fuse_req_ready;
  assign stage_fire = fuse_req_valid && fuse_req_ready && !grant_header;
  assign stage_fuse.req_ready = rst_n && !outstanding && !grant_header && fuse_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      owner_stage <= 1'b0;
      held        <= 1'b0;
      held_stage  <= 1'b0;
    end else begin
      held       <= fuse_req_valid && !fuse_req_ready;
      held_stage <= !grant_header;
      if (header_fire || stage_fire) begin
        outstanding <= 1'b1;
        owner_stage <= stage_fire;
      end else if (fuse_rsp_valid) begin
        outstanding <= 1'b0;
      end
    end
  end

  assign stage_fuse.rsp_valid = fuse_rsp_valid && outstanding && owner_stage;
  assign stage_fuse.rsp_data  = fuse_rsp_data;
  assign stage_fuse.rsp_err   = fuse_rsp_err;

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= L_SCRUB;
      slot        <= '0;
      header      <= '0;
      tamper_seen <= 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        result[s]      <= LOAD_NONE;
        load_status[s] <= STS_SUCCESS;
      end
    end else begin
      if (tamper && (state != L_DONE)) tamper_seen <= 1'b1;

      case (state)
        L_SCRUB: if (scrub_done) state <= L_HEADER;

        // After a tamper no slot is loaded again until reset. A header
        // request already on the port is finished first and its word dropped.
        L_HEADER: begin
          if (header_fire) begin
            state <= L_HEADER_WAIT;
          end else if ((tamper_seen || tamper) && !header_valid) begin
            result[slot]      <= LOAD_REFUSED;
            load_status[slot] <= STS_TAMPER;
            state             <= L_NEXT;
          end
        end

        L_HEADER_WAIT: begin
          if (fuse_rsp_valid) begin
            header <= fuse_rsp_data;
            if (tamper_seen || tamper) begin
              result[slot]      <= LOAD_REFUSED;
              load_status[slot] <= STS_TAMPER;
              state             <= L_NEXT;
            end else if (fuse_rsp_err) begin
              result[slot] <= LOAD_FUSE_ERR;
              state        <= L_NEXT;
            end else if (!fuse_rsp_data[HDR_PRESENT]) begin
              state <= L_NEXT;
            end else begin
              state <= L_JOB;
            end
          end
        end

        // A tamper pulse that passes while the job waits for the dispatcher
        // must still refuse it, because the decode would see tamper low.
        L_JOB: begin
          if (job.job_valid && job.job_ready) begin
            state <= L_END;
          end else if (tamper_seen) begin
            result[slot]      <= LOAD_REFUSED;
            load_status[slot] <= STS_TAMPER;
            state             <= L_NEXT;
          end
        end

        L_END: begin
          if (job.end_valid) begin
            result[slot]      <= (job.end_status == STS_SUCCESS) ? LOAD_DONE : LOAD_REFUSED;
            load_status[slot] <= job.end_status;
            state             <= L_NEXT;
          end
        end

        // A stager read left over from a voided load ends before the fuse
        // space closes
        L_NEXT: begin
          if (slot != slot_t'(NUM_SLOTS - 1)) begin
            slot  <= slot + slot_t'(1);
            state <= L_HEADER;
          end else if (!outstanding && !stage_fuse.req_valid) begin
            state <= L_DONE;
          end
        end

        default: state <= L_DONE;
      endcase
    end
  end

  assign loading = (state != L_DONE);
  assign done = (state == L_DONE);

  // KEY_LOAD DESCRIPTOR
  desc_t desc;

  always_comb begin
    desc            = '0;
    desc.opcode     = OP_KEY_LOAD;
    desc.size       = header[HDR_SIZE_LSB+:8];
    desc.slot       = slot;
    desc.tag        = 32'(slot);
    desc.in_addr    = FUSE_SPACE_BASE + {45'h0, header[HDR_WORD_LSB+:FUSE_ADDR_BITS], 3'b000};
    desc.in_len     = 32'(header[HDR_BYTES_LSB+:16]);
    desc.owner_mask = 64'(1) << BUS_FUNC;
  end

  assign job.job_valid = (state == L_JOB) && !tamper_seen;
  assign job.job_tag   = LOADER_TAG;
  assign job.job_queue = '0;
  assign job.job_func  = LOADER_FUNC;
  assign job.job_desc  = desc;
  assign job.end_ready = (state == L_END);

  logic unused_fields;
  assign unused_fields = ^{job.end_tag, header[63:48], header[15:8], stage_fuse.req_write,
      stage_fuse.req_data};

endmodule
