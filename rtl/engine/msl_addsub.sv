// Add/subtract/select unit for modular sums, selects, table scans and compares on 512-bit slices
module msl_addsub
  import msl_pkg::*;
  import msl_addsub_pkg::*;
#(
    parameter int unsigned WORD_BITS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    msl_unit_if.unit       cmd,
    msl_ram_port_if.client ram,
    msl_fwd_if.addsub      fwd,
    msl_modc_if.addsub     modc,
    msl_digit_if.addsub    digit,

    output logic idle
);

  localparam int unsigned LANES = CTX_BANKS;
  localparam int unsigned LANE_BITS = $clog2(LANES);
  localparam int unsigned SLICE_BITS = LANES * WORD_BITS;
  localparam int unsigned RESULT_SLOTS = 10;  // a 65-word value needs nine
  localparam int unsigned CONST_BITS = $bits(msl_curve_pkg::CONST_ROM[0]);
  localparam int unsigned CONST_SLICES = (CONST_BITS + SLICE_BITS - 1) / SLICE_BITS;

  typedef logic [SLICE_BITS-1:0] slice_t;

  function automatic logic wants_digit(input as_op_e op);
    return op inside {AS_SEL, AS_SCAN};
  endfunction

  // Words from one table entry to the next, the coordinate count times (s + 1)
  function automatic ctx_addr_t entry_stride(input words_t words, input logic [1:0] coords);
    ctx_addr_t len;
    len = ctx_addr_t'(words) + ctx_addr_t'(1);
    unique case (coords)
      2'd0:    return len;
      2'd1:    return len << 1;
      2'd2:    return (len << 1) + len;
      default: return len << 2;
    endcase
  endfunction

  // ABORT AND COMMAND QUEUE
  // The abort is registered here, so no output waits on it. The unit then
  // drops its work a cycle after the sequencer, which has flushed its
  // scoreboard by then. Commands wait in a two-entry queue and a step reads
  // from registered state only, so no port reaches another in one cycle.
  logic             abort_q;
  logic             running;  // out of reset and not aborting
  as_cmd_t          new_cmd;
  as_cmd_t          cur;
  as_cmd_t          next_cmd;
  logic             next_valid;
  logic             fe_busy;
  logic             fe_fwd;
  logic             fe_clear;
  logic             cmd_started;
  logic             dig_wait;
  logic             accept;
  logic             head_done;
  logic             head_free;
  as_cmd_t          head_cmd;  // the command that heads the queue next
  logic             clear_now;
  logic             wipe;  // clear or abort
  logic             pipe_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  as_cmd_t          view;  // imm bits above the scan shape are spare
  /* verilator lint_on UNUSEDSIGNAL */
  slice_idx_t       slice_q;
  logic             phase_q;  // second read of a slice
  logic       [3:0] entry_q;
  logic       [1:0] coord_q;
  ctx_addr_t        entry_addr_q;
  ctx_addr_t        row_addr_q;
  ctx_addr_t        coord_addr_q;
  ctx_addr_t        dst_base_q;
  ctx_addr_t        stride_q;
  digit_t           dig_q;
  logic             dig_bit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
      running <= 1'b0;
    end else begin
      abort_q <= abort;
      running <= !abort;
    end
  end

  assign new_cmd = cmd.cmd;
  assign cmd.ready = running && !next_valid;
  assign accept = cmd.valid && cmd.ready;
  assign view = cur;

  slice_idx_t       v_slice;
  logic             v_phase;
  logic       [3:0] v_entry;
  logic       [1:0] v_coord;
  ctx_addr_t        v_entry_addr;
  ctx_addr_t        v_dst_base;
  count_t           v_len;
  slice_idx_t       v_last_slice;
  logic       [3:0] v_last_entry;
  logic       [1:0] v_last_coord;
  logic             v_signed;
  logic             dig_take;
  ctx_addr_t        v_row_addr;
  ctx_addr_t        v_coord_addr;
  ctx_addr_t        v_stride;

  always_comb begin
    v_slice      = slice_q;
    v_phase      = phase_q;
    v_entry      = entry_q;
    v_coord      = coord_q;
    v_entry_addr = entry_addr_q;
    v_dst_base   = dst_base_q;
    v_len        = count_t'(view.words) + count_t'(1);
    v_last_slice = slice_idx_t'(view.words >> LANE_BITS);
    v_last_entry = view.imm[3:0];
    v_last_coord = view.imm[5:4];
    v_signed     = view.imm[6];
    v_row_addr   = row_addr_q;
    v_coord_addr = coord_addr_q;
    v_stride     = stride_q;
  end

  // The digit is taken once its command heads the queue, and the first step waits for it
  assign digit.ready = fe_busy && dig_wait;
  assign dig_take = digit.ready && digit.valid;

  // STEP OF A COMMAND
  logic      cmd_step;
  logic      cmd_go;  // the step has no result hazard
  logic      step_wait;
  logic      cmd_rd;
  ctx_addr_t cmd_addr;
  logic      cmd_slot;
  logic      cmd_end;
  logic      slice_end;
  step_t     cmd_item;
  logic      fwd_held;

  // A product stream goes first unless a command has started, and its beats are not split
  always_comb begin
    cmd_step = fe_busy && !dig_wait && (cmd_started || (!fwd_held && !fe_fwd));
  end

  msl_addsub_step u_step (
      .command     (view),
      .slice       (v_slice),
      .phase       (v_phase),
      .entry       (v_entry),
      .coord       (v_coord),
      .entry_addr  (v_entry_addr),
      .dst_base    (v_dst_base),
      .length      (v_len),
      .last_slice  (v_last_slice),
      .last_entry  (v_last_entry),
      .last_coord  (v_last_coord),
      .signed_digit(v_signed),
      .digit       (dig_q),
      .digit_bit   (dig_bit_q),
      .item        (cmd_item),
      .reads       (cmd_rd),
      .addr        (cmd_addr),
      .takes_slot  (cmd_slot),
      .ends        (cmd_end),
      .ends_slice  (slice_end)
  );

  // STEP OF A PRODUCT BEAT
  // Beats are held in a register, so that the unit's ready never follows the RAM grant
  /* verilator lint_off UNUSEDSIGNAL */
  mul_cmd_t fwd_cmd_q;  // the A and B sources of the product are not used
  /* verilator lint_on UNUSEDSIGNAL */
  slice_t fwd_data;
  logic fwd_step;
  logic fwd_take;
  slice_idx_t fwd_beat;
  logic fwd_last;
  step_t fwd_item;

  assign fwd.ready = !fwd_held;

  always_comb begin
    fwd_step = fwd_held && !cmd_started && !fe_clear;
    fwd_item = '0;
    fwd_item.role = RL_FWD;
    fwd_item.mode = (fwd_cmd_q.op == MUL_ABMC) ? AR_SUB : AR_ADD;
    fwd_item.launch = 1'b1;
    fwd_item.first = (fwd_beat == '0);
    fwd_item.last = fwd_last;
    fwd_item.writes = 1'b1;
    fwd_item.wb = fwd_last;
    fwd_item.slice = fwd_beat;
    fwd_item.mod_sel = fwd_cmd_q.mod_sel;
    fwd_item.lane_mask = lanes_below(count_t'(fwd_cmd_q.words) + count_t'(1), fwd_beat);
    fwd_item.n_mask = lanes_below(count_t'(fwd_cmd_q.words), fwd_beat);
    fwd_item.wr_addr = fwd_cmd_q.dst + ctx_addr_t'({fwd_beat, LANE_BITS'(0)});
    fwd_item.tag = fwd_cmd_q.tag;
    fwd_item.reads = 1'b1;
    fwd_item.rd_addr = fwd_cmd_q.src_c + ctx_addr_t'({fwd_beat, LANE_BITS'(0)});
  end

  // READ ISSUE
  logic  step_valid;
  logic  step_rd;
  logic  step_slot;
  logic  slot_free;
  logic  step_done;
  step_t step_item;
  logic  rel_now;
  tag_t  rel_now_tag;

  always_comb begin
    if (fwd_step) begin
      step_valid = 1'b1;
      step_rd = 1'b1;
      step_slot = 1'b1;
      step_item = fwd_item;
      ram.rd_addr = fwd_item.rd_addr;
      ram.rd_mask = fwd_item.lane_mask;
    end else begin
      step_valid = cmd_go;
      step_rd = cmd_rd;
      step_slot = cmd_slot;
      step_item = cmd_item;
      ram.rd_addr = cmd_addr;
      ram.rd_mask = cmd_item.lane_mask;
    end
  end

  assign cmd_go = cmd_step && !step_wait;

  assign ram.rd_req = step_valid && step_rd && (slot_free || !step_slot);
  assign step_done = step_valid && (slot_free || !step_slot) && (!step_rd || ram.rd_gnt);
  assign fwd_take = fwd_step && step_done;

  always_ff @(posedge clk) begin
    if (!rst_n || abort_q) begin
      fwd_held  <= 1'b0;
      fwd_cmd_q <= '0;
      fwd_beat  <= '0;
      fwd_last  <= 1'b0;
    end else if (fwd.valid && !fwd_held) begin
      fwd_held  <= 1'b1;
      fwd_cmd_q <= fwd.cmd;
      fwd_beat  <= fwd.beat;
      fwd_last  <= fwd.last;
    end else if (fwd_take) begin
      fwd_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || wipe) fwd_data <= '0;
    else if (fwd.valid && !fwd_held) fwd_data <= fwd.data;
  end

  // FRONT END STATE
  assign head_done = (cmd_go && step_done && cmd_end) || clear_now;
  assign head_free = (!fe_busy && !fe_clear) || head_done;
  assign head_cmd  = next_valid ? next_cmd : new_cmd;

  always_ff @(posedge clk) begin
    if (!rst_n || abort_q) begin
      fe_busy     <= 1'b0;
      fe_fwd      <= 1'b0;
      fe_clear    <= 1'b0;
      cmd_started <= 1'b0;
      dig_wait    <= 1'b0;
      next_valid  <= 1'b0;
      cur         <= '0;
      next_cmd    <= '0;
      slice_q     <= '0;
      phase_q     <= 1'b0;
      entry_q     <= '0;
      coord_q     <= '0;
    end else begin
      if (head_done) begin
        fe_busy     <= 1'b0;
        fe_clear    <= 1'b0;
        cmd_started <= 1'b0;
      end
      if (head_free && (next_valid || accept)) begin
        cur <= head_cmd;
        if (head_cmd.op == AS_CLEAR) fe_clear <= 1'b1;
        else fe_busy <= 1'b1;
        dig_wait <= wants_digit(head_cmd.op);
      end else if (dig_take) begin
        dig_wait <= 1'b0;
      end
      if (accept && (next_valid || !head_free)) next_cmd <= new_cmd;
      next_valid <= (accept && (next_valid || !head_free)) || (next_valid && !head_free);
      if (fwd_take) fe_fwd <= !fwd_last;

      if (cmd_go && step_done) begin
        if (!cmd_end) cmd_started <= 1'b1;
        if (cmd_end) begin
          slice_q <= '0;
          phase_q <= 1'b0;
          entry_q <= '0;
          coord_q <= '0;
        end else if (slice_end) begin
          phase_q <= 1'b0;
          entry_q <= '0;
          if (v_slice == v_last_slice) begin
            slice_q <= '0;
            coord_q <= v_coord + 2'd1;
          end else begin
            slice_q <= v_slice + slice_idx_t'(1);
          end
        end else if (view.op != AS_SCAN || v_entry == v_last_entry) begin
          phase_q <= 1'b1;
        end else begin
          entry_q <= v_entry + 4'd1;
        end
      end
    end
  end

  // SCAN ADDRESSES
  // Entry e of coordinate c, slice j sits at src_a + c (s + 1) + e stride + 8 j
  ctx_addr_t scan_len;
  ctx_addr_t scan_next_row;

  assign scan_len = ctx_addr_t'(v_len);

  always_comb begin
    if (v_slice == v_last_slice) scan_next_row = v_coord_addr + scan_len;
    else scan_next_row = v_row_addr + ctx_addr_t'(LANES);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_addr_q <= '0;
      row_addr_q   <= '0;
      coord_addr_q <= '0;
      dst_base_q   <= '0;
      stride_q     <= '0;
    end else begin
      if (cmd_go && step_done && view.op == AS_SCAN) begin
        if (slice_end) begin
          row_addr_q   <= scan_next_row;
          entry_addr_q <= scan_next_row;
          if (v_slice == v_last_slice) begin
            coord_addr_q <= scan_next_row;
            dst_base_q   <= v_dst_base + scan_len;
          end
        end else if (v_entry != v_last_entry) begin
          entry_addr_q <= v_entry_addr + v_stride;
        end
      end
      if (head_free && (next_valid || accept)) begin
        entry_addr_q <= head_cmd.src_a;
        row_addr_q   <= head_cmd.src_a;
        coord_addr_q <= head_cmd.src_a;
        dst_base_q   <= head_cmd.dst;
        stride_q     <= entry_stride(head_cmd.words, head_cmd.imm[5:4]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dig_q     <= '0;
      dig_bit_q <= 1'b0;
    end else if (wipe) begin
      dig_q     <= '0;
      dig_bit_q <= 1'b0;
    end else if (dig_take) begin
      dig_q     <= digit.digit;
      dig_bit_q <= digit.bit_value;
    end
  end

  // Release after the last read of a command, or after its last step without reads
  always_comb begin
    rel_now = 1'b0;
    rel_now_tag = step_item.tag;
    if (step_done && step_item.wb && step_item.role == RL_FWD) rel_now = 1'b1;
    if (step_done && !fwd_step && cmd_end) rel_now = 1'b1;
    if (clear_now) begin
      rel_now = 1'b1;
      rel_now_tag = cur.tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort_q) begin
      cmd.rel_valid <= 1'b0;
    end else begin
      cmd.rel_valid <= rel_now;
    end
    cmd.rel_tag <= rel_now_tag;
  end

  // READ DATA ALIGNMENT
  logic   m1_valid;
  step_t  m1_item;
  slice_t m1_beat;
  logic   m2_valid;
  step_t  m2_item;
  slice_t m2_beat;
  slice_t m2_const;
  slice_t const_slice;

  // RESULT HAZARD
  // A read of a row that an earlier command has still to decide waits, so
  // that the bypass finds the chosen candidate in the cycle after the read.
  // The wait follows from addresses and pipeline occupancy alone.
  logic   slot_wait;

  // A last slice that launches now decides next cycle, when the look finds it.
  logic   decide_next;

  assign decide_next = m2_valid && m2_item.launch && m2_item.writes && m2_item.last;

  always_comb begin
    step_wait = cmd_rd && (slot_wait ||
        (m1_valid && m1_item.launch && m1_item.writes && m1_item.wr_addr == cmd_addr &&
         m1_item.tag != view.tag) ||
        (m2_valid && m2_item.launch && m2_item.writes && !m2_item.last &&
         m2_item.wr_addr == cmd_addr && m2_item.tag != view.tag));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort_q) begin
      m1_valid <= 1'b0;
      m2_valid <= 1'b0;
    end else begin
      m1_valid <= step_done;
      m2_valid <= m1_valid;
    end
  end

  always_comb begin
    logic [CONST_SLICES*SLICE_BITS-1:0] value;
    value = '0;
    for (int unsigned i = 0; i < msl_curve_pkg::NUM_CONSTS; i++) begin
      if (m1_item.const_index == 10'(i))
        value = (CONST_SLICES * SLICE_BITS)'(msl_curve_pkg::CONST_ROM[i]);
    end
    const_slice = '0;
    for (int unsigned j = 0; j < CONST_SLICES; j++) begin
      if (m1_item.slice == slice_idx_t'(j)) const_slice = value[j*SLICE_BITS+:SLICE_BITS];
    end
    if (m1_item.load_zero || m1_item.role != RL_CONST) const_slice = '0;
  end

  // The step is registered every cycle and m1_valid says whether it went
  // out, which keeps the grant out of the enables of these registers.
  always_ff @(posedge clk) begin
    if (!rst_n || wipe) begin
      m1_item  <= '0;
      m1_beat  <= '0;
      m2_item  <= '0;
      m2_beat  <= '0;
      m2_const <= '0;
    end else begin
      m1_item <= step_item;
      if (fwd_step) m1_beat <= fwd_data;
      if (m1_valid) begin
        m2_item  <= m1_item;
        m2_beat  <= m1_beat;
        m2_const <= const_slice;
      end
    end
  end

  // The modulus slice is asked for one cycle ahead so it lands with the data
  assign modc.rd_valid = m1_valid && m1_item.launch && m1_item.mode != AR_PASS;
  assign modc.mod_sel  = m1_item.mod_sel;
  assign modc.slice    = m1_item.slice;

  // RESULT BYPASS
  // Words of a row that another command has decided but not yet written are
  // taken from its result slot, looked up a cycle after the read.
  lanes_t look_mask;
  slice_t look_data;
  lanes_t bypass_mask;
  slice_t bypass_data;

  always_ff @(posedge clk) begin
    if (!rst_n || wipe) begin
      bypass_mask <= '0;
      bypass_data <= '0;
    end else begin
      bypass_mask <= (m1_valid && m1_item.reads) ? look_mask : '0;
      bypass_data <= look_data;
    end
  end

  // OPERAND SELECTION
  slice_t rd_data;
  slice_t a_hold;
  slice_t scan_hold;
  slice_t scan_pick;
  slice_t launch_a;
  slice_t launch_b;
  slice_t lane_bits;
  slice_t n_bits;
  logic   launch;

  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      rd_data[k*WORD_BITS+:WORD_BITS] = bypass_mask[k] ? bypass_data[k*WORD_BITS+:WORD_BITS] :
          ram.rd_data[k];
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      lane_bits[k*WORD_BITS+:WORD_BITS] = {WORD_BITS{m2_item.lane_mask[k]}};
      n_bits[k*WORD_BITS+:WORD_BITS]    = {WORD_BITS{m2_item.n_mask[k]}};
    end
    scan_pick = m2_item.hit ? rd_data : (m2_item.scan_first ? '0 : scan_hold);
    launch = m2_valid && m2_item.launch;
    unique case (m2_item.role)
      RL_B: begin
        launch_a = m2_item.sel_bit ? rd_data : a_hold;
        launch_b = (m2_item.mode == AR_PASS) ? '0 : rd_data;
      end
      RL_ONE: begin
        launch_a = rd_data;
        launch_b = m2_item.doubled ? rd_data : '0;
      end
      RL_CONST: begin
        launch_a = m2_const;
        launch_b = '0;
      end
      RL_SCAN: begin
        launch_a = scan_pick;
        launch_b = '0;
      end
      RL_INF: begin
        launch_a = m2_item.infinity ? rd_data : scan_hold;
        launch_b = '0;
      end
      RL_FWD: begin
        launch_a = m2_beat;
        launch_b = rd_data;
      end
      default: begin
        launch_a = a_hold;
        launch_b = rd_data;
      end
    endcase
    launch_a = launch_a & lane_bits;
    launch_b = launch_b & lane_bits;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || wipe) begin
      a_hold    <= '0;
      scan_hold <= '0;
    end else if (m2_valid) begin
      if (m2_item.role == RL_A) a_hold <= rd_data;
      if (m2_item.role == RL_SCAN) scan_hold <= scan_pick;
    end
  end

  // ARITHMETIC
  logic   out_valid;
  logic   out_last;
  slice_t out_p;
  slice_t out_q;
  logic   out_decision;

  msl_addsub_arith #(
      .WORD_BITS(WORD_BITS),
      .LANES    (LANES)
  ) u_arith (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (abort_q),
      .clear       (wipe),
      .in_valid    (launch),
      .in_mode     (m2_item.mode),
      .in_first    (m2_item.first),
      .in_last     (m2_item.last),
      .in_neg_sel  (m2_item.neg_sel),
      .in_a        (launch_a),
      .in_b        (launch_b),
      .in_n        (modc.rd_data & n_bits),
      .out_valid   (out_valid),
      .out_last    (out_last),
      .out_p       (out_p),
      .out_q       (out_q),
      .out_decision(out_decision)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  step_t s1_item;  // only the write fields are used past the launch
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n || wipe) begin
      s1_item <= '0;
    end else if (launch) begin
      s1_item <= m2_item;
    end
  end

  // COMPARE RESULT
  always_ff @(posedge clk) begin
    if (!rst_n || abort_q) begin
      cmd.flag_valid <= 1'b0;
      cmd.flag       <= 1'b0;
    end else begin
      cmd.flag_valid <= out_valid && out_last && !s1_item.writes;
      cmd.flag       <= out_valid && out_last && !s1_item.writes && out_decision;
    end
  end

  // RESULT SLOTS
  // Slices wait here until the last slice of their pass has chosen between
  // the two candidates, then drain in order through the write port.
  logic slot_reserve;
  logic slot_fill;
  logic slots_empty;
  logic slot_wb_valid;
  tag_t slot_wb_tag;

  assign slot_reserve = step_done && step_slot;
  assign slot_fill = out_valid && s1_item.writes;

  msl_addsub_slots #(
      .WORD_BITS   (WORD_BITS),
      .RESULT_SLOTS(RESULT_SLOTS)
  ) u_slots (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (abort_q),
      .clear      (wipe),
      .reserve    (slot_reserve),
      .free       (slot_free),
      .empty      (slots_empty),
      .in_valid   (slot_fill),
      .in_last    (out_last),
      .in_decision(out_decision),
      .in_p       (out_p),
      .in_q       (out_q),
      .in_addr    (s1_item.wr_addr),
      .in_mask    (s1_item.lane_mask),
      .in_wb      (s1_item.wb),
      .in_tag     (s1_item.tag),
      .wr_req     (ram.wr_req),
      .wr_addr    (ram.wr_addr),
      .wr_mask    (ram.wr_mask),
      .wr_data    (ram.wr_data),
      .wr_gnt     (ram.wr_gnt),
      .wb_valid   (slot_wb_valid),
      .wb_tag     (slot_wb_tag),
      .look_addr  (m1_item.rd_addr),
      .look_tag   (m1_item.tag),
      .look_mask  (look_mask),
      .look_data  (look_data),
      .query_addr (cmd_addr),
      .query_tag  (view.tag),
      .decide_next(decide_next),
      .query_wait (slot_wait)
  );

  // CLEAR
  // An abort wipes the operands, sums and results as a clear does, because an
  // FLR or tamper must not leave them until the sequencer's scrub.
  assign pipe_empty = !m1_valid && !m2_valid && !out_valid && slots_empty && !fwd_held && !fe_fwd;
  assign clear_now = fe_clear && pipe_empty;
  assign wipe = clear_now || abort_q;

  // WRITE-BACK EVENTS
  assign cmd.wb_valid = slot_wb_valid || (clear_now && !abort_q);
  assign cmd.wb_tag = clear_now ? cur.tag : slot_wb_tag;

  assign idle = !fe_busy && !fe_fwd && !fe_clear && !next_valid && !fwd_held && pipe_empty;

endmodule
