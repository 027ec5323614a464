// Engine sequencer: job control, in-order microcode issue and the register scoreboard
module msl_seq
  import msl_pkg::*;
  import msl_ucode_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 16
) (
    input logic clk,
    input logic rst_n,

    // JOB CONTROL
    input  logic        [       NUM_CTX-1:0] ctx_ready,
    input  opcode_e                          ctx_op     [NUM_CTX],
    input  size_e                            ctx_size   [NUM_CTX],
    output logic                             start,
    output logic                             start_ctx,
    output logic                             busy,
    output logic                             run_ctx,
    output logic                             done,
    output logic                             done_ctx,
    output eng_status_e                      done_status,
    output logic        [REMAINING_BITS-1:0] remaining,
    input  logic                             abort,

    // UNITS
    msl_unit_if.seq mul_if,
    msl_unit_if.seq as_if,
    msl_unit_if.seq sc_if,
    input logic units_idle,
    output logic unit_abort  // squash every write-back in flight
);

  localparam int unsigned STACK_DEPTH = 4;
  localparam int unsigned NUM_COUNTERS = 4;
  localparam int unsigned TAG_INDEX_BITS = $clog2(NUM_TAGS);
  localparam int unsigned SLOT_SHIFT = $clog2(SB_SLOT_WORDS);
  localparam int unsigned SLOT_INDEX_BITS = CTX_ADDR_BITS - SLOT_SHIFT;

  typedef logic [SLOT_INDEX_BITS-1:0] slot_t;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_RUN,
    JOB_ABORT,
    JOB_SCRUB,
    JOB_DRAIN
  } job_state_e;

  typedef struct packed {
    uc_instr_t           instr;
    pc_t                 pc;
    logic [SB_SLOTS-1:0] a_mask;
    logic [SB_SLOTS-1:0] b_mask;
    logic [SB_SLOTS-1:0] rd_mask;
    logic [SB_SLOTS-1:0] hold_mask;
    logic [SB_SLOTS-1:0] wr_mask;
    logic                rel;
    logic                wb;
    logic                flag;
  } decoded_t;

  job_state_e state;
  logic in_run;  // state is JOB_RUN, a copy for the issue path
  logic in_abort;  // state is JOB_ABORT, a copy for the units and the scoreboard
  logic job_ctx;
  logic last_ctx;
  logic prog_found;
  pc_t prog_entry;
  logic [REMAINING_BITS-1:0] prog_length;
  logic [NUM_CTX-1:0] startable;
  logic pick_ctx;
  logic fault;
  logic zero;
  logic invalid;  // input refused by the program
  logic rejected;  // signature does not verify
  logic aborted;
  logic timed;  // a program runs, so its length is known
  logic [1:0] scrub_step;

  logic fetch_enable;
  pc_t pc;
  logic fetch_valid;
  uc_instr_t fetch_instr;
  pc_t fetch_pc;
  logic decode_valid;
  decoded_t decoded;
  logic advance;
  logic redirect;
  pc_t redirect_pc;

  // The span fields are consumed by decode, issue uses the rest
  /* verilator lint_off UNUSEDSIGNAL */
  uc_instr_t instr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [9:0] imm;
  ctx_addr_t src_a;
  logic unit_op;
  logic hazard;
  logic can_issue;
  logic issue;
  logic unit_ready;
  logic ctl_done;

  logic [TAG_INDEX_BITS-1:0] next_tag;
  logic [TAG_INDEX_BITS-1:0] cmp_tag;
  logic flag_value;
  logic [9:0] counter[NUM_COUNTERS];
  pc_t stack[STACK_DEPTH];
  logic [$clog2(STACK_DEPTH)-1:0] stack_ptr;

  logic [SB_SLOTS-1:0] pending_wr;
  logic [SB_SLOTS-1:0] locked;
  // Read by the bound write checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SB_SLOTS-1:0] rd_locked;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_TAGS-1:0] tag_busy;
  logic flag_pending;
  logic all_idle;
  uc_kind_e issue_kind;
  logic [3:0] issue_op;
  logic [SB_SLOTS-1:0] issue_rd;
  logic [SB_SLOTS-1:0] issue_hold;
  logic [SB_SLOTS-1:0] issue_wr;
  logic issue_rel;
  logic issue_wb;
  logic issue_flag;
  logic issue_fwd;
  logic query_mul;
  logic query_as;
  logic issue_as_fwd;
  logic [SB_SLOTS-1:0] lock_hold;
  logic query_raw;
  logic query_fwd_a;
  logic query_fwd_b;
  logic [SB_SLOTS-1:0] lock_rd;

  // EVENTS A COMMAND REPORTS
  function automatic logic [2:0] events_of(input uc_kind_e kind, input logic [3:0] op);
    logic rel_event;
    logic wb_event;
    logic flag_event;
    rel_event  = 1'b1;
    wb_event   = 1'b1;
    flag_event = 1'b0;
    case (kind)
      UC_MUL: begin
        case (mul_op_e'(op[2:0]))
          MUL_LDMOD: wb_event = 1'b0;
          MUL_CLEAR: begin
            rel_event = 1'b0;
            wb_event  = 1'b0;
          end
          default:   ;
        endcase
      end
      UC_AS: begin
        case (as_op_e'(op))
          AS_CMP: begin
            wb_event   = 1'b0;
            flag_event = 1'b1;
          end
          default: ;
        endcase
      end
      UC_SC: ;
      default: begin
        rel_event = 1'b0;
        wb_event  = 1'b0;
      end
    endcase
    return {rel_event, wb_event, flag_event};
  endfunction

  // Slots from the one holding addr on, span of them
  function automatic logic [SB_SLOTS-1:0] slot_mask(input slot_t first_slot, input span_t span);
    logic [SB_SLOTS-1:0] mask;
    logic [SLOT_INDEX_BITS:0] first;
    logic [SLOT_INDEX_BITS:0] last;
    first = {1'b0, first_slot};
    last  = first + (SLOT_INDEX_BITS + 1)'(span);
    for (int unsigned slot = 0; slot < SB_SLOTS; slot++) begin
      mask[slot] = (slot >= first) && (slot < last);
    end
    return mask;
  endfunction

  // PROGRAM LOOKUP
  always_comb begin
    startable = ctx_ready;
    if (done && startable[done_ctx]) startable[done_ctx] = 1'b0;
    if (&startable) pick_ctx = ~last_ctx;
    else pick_ctx = startable[1];
  end

  always_comb begin
    prog_found  = 1'b0;
    prog_entry  = '0;
    prog_length = '0;
    for (int unsigned index = 0; index < NUM_PROGRAMS; index++) begin
      if (UCODE_PROGRAMS[index].op == ctx_op[pick_ctx] &&
          UCODE_PROGRAMS[index].size == ctx_size[pick_ctx]) begin
        prog_found  = 1'b1;
        prog_entry  = UCODE_PROGRAMS[index].entry;
        prog_length = UCODE_PROGRAMS[index].length;
      end
    end
  end

  // JOB STATE
  // A program is padded to its fixed length. Done waits in DRAIN until the count runs
  // out, so the cycle count never depends on how early the work ended. The RUN and
  // ABORT states have copies of their own, because the abort drives every scoreboard
  // reset and would otherwise load the issue path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= JOB_IDLE;
      in_run       <= 1'b0;
      in_abort     <= 1'b0;
      job_ctx      <= 1'b0;
      last_ctx     <= 1'b1;
      start        <= 1'b0;
      busy         <= 1'b0;
      done         <= 1'b0;
      done_status  <= ENG_OK;
      remaining    <= '0;
      fault        <= 1'b0;
      zero         <= 1'b0;
      invalid      <= 1'b0;
      rejected     <= 1'b0;
      aborted      <= 1'b0;
      timed        <= 1'b0;
      fetch_enable <= 1'b0;
    end else begin
      start <= 1'b0;
      done  <= 1'b0;
      if (busy && remaining != '0) remaining <= remaining - 1'b1;
      case (state)
        JOB_IDLE: begin
          if (|startable) begin
            state        <= prog_found ? JOB_RUN : JOB_SCRUB;
            in_run       <= prog_found;
            job_ctx      <= pick_ctx;
            last_ctx     <= pick_ctx;
            start        <= 1'b1;
            busy         <= 1'b1;
            remaining    <= prog_found ? prog_length : '0;
            fault        <= ~prog_found;
            zero         <= 1'b0;
            invalid      <= 1'b0;
            rejected     <= 1'b0;
            aborted      <= 1'b0;
            timed        <= prog_found;
            fetch_enable <= prog_found;
          end
        end
        JOB_RUN: begin
          if (abort) begin
            state        <= JOB_ABORT;
            in_run       <= 1'b0;
            in_abort     <= 1'b1;
            aborted      <= 1'b1;
            fetch_enable <= 1'b0;
          end else if (ctl_done && instr.op == 4'(CTL_END)) begin
            state        <= JOB_SCRUB;
            in_run       <= 1'b0;
            fetch_enable <= 1'b0;
          end
          if (ctl_done && instr.op == 4'(CTL_FAULT_IF) && flag_value == instr.imm[0]) fault <= 1'b1;
          if (ctl_done && instr.op == 4'(CTL_ZERO_IF) && flag_value == instr.imm[0]) zero <= 1'b1;
          if (ctl_done && instr.op == 4'(CTL_INVALID_IF) && flag_value == instr.imm[0])
            invalid <= 1'b1;
          if (ctl_done && instr.op == 4'(CTL_REJECT_IF) && flag_value == instr.imm[0])
            rejected <= 1'b1;
        end
        JOB_ABORT: begin
          state    <= JOB_SCRUB;
          in_abort <= 1'b0;
        end
        JOB_SCRUB: begin
          if (abort) aborted <= 1'b1;
          if (scrub_step == 2'd3) state <= JOB_DRAIN;
        end
        JOB_DRAIN: begin
          if (abort) aborted <= 1'b1;
          if (all_idle && units_idle && (!timed || aborted || abort || remaining < REMAINING_BITS'(2))) begin
            state     <= JOB_IDLE;
            busy      <= 1'b0;
            done      <= 1'b1;
            remaining <= '0;
            if (aborted || abort) done_status <= ENG_ABORTED;
            else if (fault) done_status <= ENG_FAULT;
            else if (invalid) done_status <= ENG_INVALID_INPUT;
            else if (rejected) done_status <= ENG_SIG_INVALID;
            else if (zero) done_status <= ENG_ZERO_RESULT;
            else done_status <= ENG_OK;
          end
        end
        default: begin
          state    <= JOB_IDLE;
          in_run   <= 1'b0;
          in_abort <= 1'b0;
        end
      endcase
    end
  end

  assign start_ctx  = job_ctx;
  assign run_ctx    = job_ctx;
  assign done_ctx   = job_ctx;
  assign unit_abort = in_abort;

  // FETCH
  assign advance = !decode_valid || issue || ctl_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pc           <= '0;
      fetch_valid  <= 1'b0;
      fetch_instr  <= '0;
      fetch_pc     <= '0;
      decode_valid <= 1'b0;
      decoded      <= '0;
    end else if (state == JOB_IDLE) begin
      pc           <= prog_entry;
      fetch_valid  <= 1'b0;
      decode_valid <= 1'b0;
    end else if (!fetch_enable || abort || redirect) begin
      if (redirect) pc <= redirect_pc;
      fetch_valid  <= 1'b0;
      decode_valid <= 1'b0;
    end else if (advance) begin
      pc <= pc + 1'b1;
      fetch_valid <= 1'b1;
      fetch_instr <= UCODE_ROM[pc[UCODE_INDEX_BITS-1:0]];
      fetch_pc <= pc;

      // DECODE
      decode_valid <= fetch_valid;
      decoded.instr <= fetch_instr;
      decoded.pc <= fetch_pc;
      decoded.a_mask <= slot_mask(slot_t'(fetch_instr.src_a >> SLOT_SHIFT), fetch_instr.span_a);
      decoded.b_mask <= slot_mask(slot_t'(fetch_instr.src_b >> SLOT_SHIFT), fetch_instr.span_b);
      decoded.rd_mask <= slot_mask(
          slot_t'(fetch_instr.src_a >> SLOT_SHIFT), fetch_instr.span_a
      ) | slot_mask(
          slot_t'(fetch_instr.src_b >> SLOT_SHIFT), fetch_instr.span_b
      ) | ((fetch_instr.kind == UC_SC) ? slot_mask(
          slot_t'(fetch_instr.src_c >> SLOT_SHIFT), fetch_instr.span_c
      ) : '0);
      decoded.hold_mask <= (fetch_instr.kind == UC_MUL) ? slot_mask(
          slot_t'(fetch_instr.src_c >> SLOT_SHIFT), fetch_instr.span_c
      ) : '0;
      decoded.wr_mask <= slot_mask(slot_t'(fetch_instr.dst >> SLOT_SHIFT), fetch_instr.span_dst);
      {decoded.rel, decoded.wb, decoded.flag} <= events_of(fetch_instr.kind, fetch_instr.op);
    end
  end

  // ISSUE
  // The job end reuses the issue path to send one clear command to each unit.
  always_comb begin
    issue_kind = instr.kind;
    issue_op   = instr.op;
    issue_rd   = decoded.rd_mask;
    issue_hold = decoded.hold_mask;
    issue_wr   = decoded.wr_mask;
    issue_rel  = decoded.rel;
    issue_wb   = decoded.wb;
    issue_flag = decoded.flag;
    issue_fwd  = (instr.kind == UC_MUL) && (mul_op_e'(instr.op[2:0]) == MUL_AB);
    // A waiting command stays valid in the abort cycle, so a unit never sees it withdrawn.
    // Whatever the unit takes then is squashed by unit_abort in the next cycle.
    unit_op    = decode_valid && (instr.kind != UC_CTL) && in_run;
    if (state == JOB_SCRUB) begin
      case (scrub_step)
        2'd0: begin
          issue_kind = UC_MUL;
          issue_op   = 4'(MUL_CLEAR);
        end
        2'd1: begin
          issue_kind = UC_AS;
          issue_op   = 4'(AS_CLEAR);
        end
        default: begin
          issue_kind = UC_SC;
          issue_op   = 4'(SC_CLEAR);
        end
      endcase
      issue_rd   = '0;
      issue_hold = '0;
      issue_wr   = '0;
      {issue_rel, issue_wb, issue_flag} = events_of(issue_kind, issue_op);
      issue_fwd  = 1'b0;
      unit_op    = (scrub_step != 2'd3);
    end
  end

  assign instr = decoded.instr;
  assign imm = instr.imm + (instr.index ? counter[instr.counter] : 10'd0);
  assign src_a = (instr.guard && (fault || zero || invalid || rejected)) ? instr.src_b : instr.src_a;

  always_comb begin
    case (issue_kind)
      UC_MUL:  unit_ready = mul_if.ready;
      UC_AS:   unit_ready = as_if.ready;
      UC_SC:   unit_ready = sc_if.ready;
      default: unit_ready = 1'b0;
    endcase
  end

  // A source must not have a pending write, and the destination must be neither locked nor pending
  assign query_mul = (issue_kind == UC_MUL) && (mul_op_e'(issue_op[2:0]) inside {MUL_AB, MUL_ABPC, MUL_ABMC});
  assign hazard = query_raw ||
                  |((issue_rd & ~(decoded.a_mask | decoded.b_mask) | issue_hold) & pending_wr) ||
                  |(issue_wr & (pending_wr | locked)) ||
                  tag_busy[next_tag] ||
                  (issue_flag && flag_pending);
  assign can_issue = unit_op && !hazard;

  // A source the multiplier takes from a product in flight is never read from the RAM,
  // so it is not locked, and the producer's own write may land before the consumer ends.
  // An add/subtract command reads such a source from the RAM once the producer's write
  // has landed, so it is held until the consumer's write-back or flag instead. A scan
  // writes past its destination's first value and is never forwarded.
  assign query_as = (issue_kind == UC_AS);
  assign issue_as_fwd = (issue_kind == UC_AS) && issue_wb && (as_op_e'(issue_op) != AS_SCAN);

  always_comb begin
    lock_rd   = issue_rd;
    lock_hold = issue_hold;
    if (query_fwd_a) lock_rd = lock_rd & ~decoded.a_mask;
    if (query_fwd_b) lock_rd = lock_rd & ~decoded.b_mask;
    if (query_as && query_fwd_a) lock_hold = lock_hold | decoded.a_mask;
    if (query_as && query_fwd_b) lock_hold = lock_hold | decoded.b_mask;
  end
  assign issue = can_issue && unit_ready;

  always_comb begin
    mul_if.valid       = can_issue && (issue_kind == UC_MUL);
    mul_if.cmd         = '0;
    mul_if.cmd.op      = mul_op_e'(issue_op[2:0]);
    mul_if.cmd.dst     = instr.dst;
    mul_if.cmd.src_a   = instr.src_a;
    mul_if.cmd.src_b   = instr.src_b;
    mul_if.cmd.src_c   = instr.src_c;
    mul_if.cmd.mod_sel = instr.mod_sel;
    mul_if.cmd.words   = instr.words;
    mul_if.cmd.tag     = tag_t'(next_tag);

    as_if.valid        = can_issue && (issue_kind == UC_AS);
    as_if.cmd          = '0;
    as_if.cmd.op       = as_op_e'(issue_op);
    as_if.cmd.dst      = instr.dst;
    as_if.cmd.src_a    = src_a;
    as_if.cmd.src_b    = instr.src_b;
    as_if.cmd.mod_sel  = instr.mod_sel;
    as_if.cmd.words    = instr.words;
    as_if.cmd.imm      = imm;
    as_if.cmd.tag      = tag_t'(next_tag);

    sc_if.valid        = can_issue && (issue_kind == UC_SC);
    sc_if.cmd          = '0;
    sc_if.cmd.op       = sc_op_e'(issue_op[2:0]);
    sc_if.cmd.src_k    = instr.src_a;
    sc_if.cmd.src_r    = instr.src_b;
    sc_if.cmd.src_m    = instr.src_c;
    sc_if.cmd.reg_sel  = instr.mod_sel;
    sc_if.cmd.words    = instr.words;
    sc_if.cmd.imm      = imm;
    sc_if.cmd.tag      = tag_t'(next_tag);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) scrub_step <= '0;
    else if (state != JOB_SCRUB) scrub_step <= '0;
    else if (issue) scrub_step <= scrub_step + 1'b1;
  end

  // CONTROL INSTRUCTIONS
  always_comb begin
    ctl_done    = 1'b0;
    redirect    = 1'b0;
    redirect_pc = instr.target;
    if (decode_valid && instr.kind == UC_CTL && in_run && !abort) begin
      case (uc_ctl_e'(instr.op))
        CTL_END, CTL_SYNC: ctl_done = all_idle && units_idle;
        CTL_FAULT_IF, CTL_ZERO_IF, CTL_INVALID_IF, CTL_REJECT_IF: ctl_done = !flag_pending;
        CTL_JMP_IF: begin
          ctl_done = !flag_pending;
          redirect = !flag_pending && (flag_value == instr.imm[0]);
        end
        CTL_JMP, CTL_CALL: begin
          ctl_done = 1'b1;
          redirect = 1'b1;
        end
        CTL_RET: begin
          ctl_done    = 1'b1;
          redirect    = 1'b1;
          redirect_pc = stack[stack_ptr-1'b1];
        end
        CTL_LOOP: begin
          ctl_done = 1'b1;
          redirect = (counter[instr.counter] != 10'd1);
        end
        default: ctl_done = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stack_ptr <= '0;
      stack     <= '{default: '0};
      counter   <= '{default: '0};
    end else if (state == JOB_IDLE) begin
      stack_ptr <= '0;
      counter   <= '{default: '0};
    end else if (ctl_done) begin
      case (uc_ctl_e'(instr.op))
        CTL_CALL: begin
          stack[stack_ptr] <= decoded.pc + 1'b1;
          stack_ptr        <= stack_ptr + 1'b1;
        end
        CTL_RET:  stack_ptr <= stack_ptr - 1'b1;
        CTL_SETC: counter[instr.counter] <= instr.imm;
        CTL_LOOP: counter[instr.counter] <= counter[instr.counter] - 10'd1;
        default:  ;
      endcase
    end
  end

  // TAGS AND FLAGS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_tag   <= '0;
      cmp_tag    <= '0;
      flag_value <= 1'b0;
    end else begin
      if (in_abort) next_tag <= '0;
      else if (issue) next_tag <= next_tag + 1'b1;
      if (issue && decoded.flag) cmp_tag <= next_tag;
      if (as_if.flag_valid) flag_value <= as_if.flag;
    end
  end

  // SCOREBOARD
  msl_seq_sb #(
      .NUM_TAGS(NUM_TAGS)
  ) u_sb (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (in_abort),
      .issue       (issue),
      .issue_tag   (next_tag),
      .issue_rd    (lock_rd),
      .issue_hold  (lock_hold),
      .issue_wr    (issue_wr),
      .issue_rel   (issue_rel),
      .issue_wb    (issue_wb),
      .issue_flag  (issue_flag),
      .issue_fwd   (issue_fwd),
      .issue_as_fwd(issue_as_fwd),
      .issue_dst   (instr.dst),
      .query_mul   (query_mul),
      .query_as    (query_as),
      .query_a     (instr.src_a),
      .query_b     (instr.src_b),
      .query_a_mask(decoded.a_mask),
      .query_b_mask(decoded.b_mask),
      .query_raw   (query_raw),
      .query_fwd_a (query_fwd_a),
      .query_fwd_b (query_fwd_b),
      .rel_valid   ({sc_if.rel_valid, as_if.rel_valid, mul_if.rel_valid}),
      .rel_tag     ({sc_if.rel_tag, as_if.rel_tag, mul_if.rel_tag}),
      .wb_valid    ({sc_if.wb_valid, as_if.wb_valid, mul_if.wb_valid}),
      .wb_tag      ({sc_if.wb_tag, as_if.wb_tag, mul_if.wb_tag}),
      .flag_valid  (as_if.flag_valid),
      .flag_tag    (cmp_tag),
      .pending_wr  (pending_wr),
      .locked      (locked),
      .rd_locked   (rd_locked),
      .tag_busy    (tag_busy),
      .flag_pending(flag_pending),
      .all_idle    (all_idle)
  );

endmodule
