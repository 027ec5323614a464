// Scalar unit that blinds a secret scalar and hands out its digits one at a time
module msl_scalar
  import msl_pkg::*;
#(
    parameter int unsigned WORD_BITS = 64,
    parameter int unsigned MAX_WORDS = 2048 / WORD_BITS  // at least CTX_BANKS
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    msl_unit_if.unit       cmd,
    msl_ram_port_if.client ram,
    msl_digit_if.scalar    digit,

    output logic idle
);

  localparam int unsigned REG_WORDS = MAX_WORDS + 1;  // k + r*m has one word more than k
  localparam int unsigned IDX_BITS = $clog2(REG_WORDS + 1);
  localparam int unsigned SLICE_BITS = $clog2(CTX_BANKS);
  localparam int unsigned SLICE_IDX_BITS = IDX_BITS - SLICE_BITS;
  localparam int unsigned DIGIT_BITS = 16;  // multiplier width on the r side
  localparam int unsigned R_DIGITS = WORD_BITS / DIGIT_BITS;
  localparam int unsigned PASS_BITS = (R_DIGITS > 1) ? $clog2(R_DIGITS) : 1;
  localparam int unsigned PARTS = WORD_BITS / DIGIT_BITS;  // 16x16 products per word
  localparam int unsigned PROD_BITS = WORD_BITS + DIGIT_BITS;
  localparam int unsigned NIB_BITS = $clog2(WORD_BITS / 4);
  localparam int unsigned PAIR_BITS = $clog2(WORD_BITS / 2);
  localparam int unsigned BIT_BITS = $clog2(WORD_BITS);
  localparam int unsigned WIDX_BITS = 10 - NIB_BITS + 1;

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [IDX_BITS-1:0] idx_t;
  typedef logic [SLICE_IDX_BITS-1:0] slice_idx_t;
  typedef logic [CTX_BANKS-1:0][WORD_BITS-1:0] slice_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WAIT,
    ST_LOAD,
    ST_FILL,
    ST_MUL,
    ST_DRAIN,
    ST_WORD_LOAD,
    ST_WORD_FILL,
    ST_WORD_RUN,
    ST_WORD_STORE
  } state_e;

  typedef enum logic [1:0] {
    LD_K,
    LD_R,
    LD_M
  } load_e;

  sc_cmd_t new_cmd;
  /* verilator lint_off UNUSEDSIGNAL */
  sc_cmd_t cur;  // the digit stage takes imm at accept
  /* verilator lint_on UNUSEDSIGNAL */
  state_e state;
  load_e load_phase;
  slice_idx_t load_slice;
  slice_idx_t load_slices;  // slices of k and of m

  // SCALAR REGISTERS AND OPERANDS
  // Packed so that synthesis keeps them in flops rather than a memory
  word_t [NUM_CTX-1:0][REG_WORDS-1:0] sreg;
  word_t [MAX_WORDS-1:0] mbuf;
  word_t rword;

  logic clear_all;
  logic accept;
  logic d1_valid;
  logic tok_valid;
  logic word_op;

  assign new_cmd = cmd.cmd;
  assign accept = cmd.valid && cmd.ready;
  assign word_op = cur.op inside {SC_NINV, SC_LOWMUL};
  assign clear_all = abort || (state == ST_WAIT && cur.op == SC_CLEAR && !tok_valid);

  // COMMAND FRONT
  // Ready comes from registers alone. A command taken in the abort cycle is
  // dropped by the abort itself.
  logic running;

  always_ff @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= !abort;
  end

  assign cmd.ready = running && (state == ST_IDLE) && !d1_valid;

  // LOAD READS
  idx_t                      load_base_word;
  ctx_addr_t                 load_addr;
  logic      [CTX_BANKS-1:0] load_mask;
  logic                      load_last;
  idx_t                      load_left;

  always_comb begin
    load_base_word = idx_t'({load_slice, SLICE_BITS'(0)});
    load_left = idx_t'(cur.words) - load_base_word;
    unique case (load_phase)
      LD_K:    load_addr = cur.src_k + ctx_addr_t'(load_base_word);
      LD_R:    load_addr = cur.src_r;
      default: load_addr = cur.src_m + ctx_addr_t'(load_base_word);
    endcase
    for (int unsigned k = 0; k < CTX_BANKS; k++) begin
      load_mask[k] = (load_phase == LD_R || word_op) ? (k == 0) : (idx_t'(k) < load_left);
    end
    if (word_op) load_last = (load_phase == LD_R) || (cur.op == SC_NINV);
    else load_last = (load_phase == LD_M) && (load_slice == load_slices - slice_idx_t'(1));
  end

  assign ram.rd_req  = (state == ST_LOAD) || (state == ST_WORD_LOAD);
  assign ram.rd_addr = load_addr;
  assign ram.rd_mask = load_mask;

  // Read tags, aligned with the data two cycles after the grant
  logic       rd_valid_q[2];
  load_e      rd_phase_q[2];
  slice_idx_t rd_slice_q[2];
  logic       rd_last_q [2];

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      rd_valid_q[0] <= 1'b0;
      rd_valid_q[1] <= 1'b0;
    end else begin
      rd_valid_q[0] <= ram.rd_req && ram.rd_gnt;
      rd_valid_q[1] <= rd_valid_q[0];
    end
    rd_phase_q[0] <= load_phase;
    rd_slice_q[0] <= load_slice;
    rd_last_q[0]  <= load_last;
    rd_phase_q[1] <= rd_phase_q[0];
    rd_slice_q[1] <= rd_slice_q[0];
    rd_last_q[1]  <= rd_last_q[0];
  end

  // MULTIPLY PASSES
  // k' = k + sum over d of (r_d * m) << 16d. Pass d walks the words of m
  // shifted left by 16d bits, so every partial sum stays word aligned.
  logic  [PASS_BITS-1:0] pass;
  idx_t                  iter;
  logic                  issue;
  logic                  issue_last;
  word_t                 m_prev;

  assign issue = (state == ST_MUL);
  assign issue_last = issue && (iter == idx_t'(cur.words)) && (pass == PASS_BITS'(R_DIGITS - 1));

  // Stage 0, shifted word of m
  logic s0_valid;
  idx_t s0_iter;
  word_t s0_shifted;
  logic [DIGIT_BITS-1:0] s0_rdigit;

  word_t m_word;
  word_t m_shifted;

  always_comb begin
    m_word = '0;
    for (int unsigned w = 0; w < MAX_WORDS; w++) begin
      m_word = m_word | (mbuf[w] & {WORD_BITS{iter == idx_t'(w) && iter < idx_t'(cur.words)}});
    end
    m_shifted = (m_word << (DIGIT_BITS * pass)) | (m_prev >> (WORD_BITS - DIGIT_BITS * pass));
  end

  // Stage 1, partial products
  logic s1_valid;
  idx_t s1_iter;
  logic [2*DIGIT_BITS-1:0] s1_part[PARTS];

  // Stage 2, product word
  logic s2_valid;
  idx_t s2_iter;
  logic [PROD_BITS-1:0] s2_prod;
  logic [PROD_BITS-1:0] even_parts;
  logic [PROD_BITS-1:0] odd_parts;

  always_comb begin
    even_parts = '0;
    odd_parts  = '0;
    for (int unsigned j = 0; j < PARTS; j++) begin
      if (j % 2 == 0) begin
        even_parts[DIGIT_BITS*j+:2*DIGIT_BITS] = s1_part[j];
      end else begin
        odd_parts[DIGIT_BITS*j+:2*DIGIT_BITS] = s1_part[j];
      end
    end
  end

  // Stage 3, accumulator word plus low product word
  logic s3_valid;
  idx_t s3_iter;
  logic s3_first;
  logic [WORD_BITS:0] s3_sum;
  logic [DIGIT_BITS-1:0] s3_high;
  word_t acc_word;

  always_comb begin
    acc_word = '0;
    for (int unsigned w = 0; w < REG_WORDS; w++) begin
      acc_word = acc_word | (sreg[cur.reg_sel][w] & {WORD_BITS{s2_iter == idx_t'(w)}});
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [PROD_BITS:0] parts_sum;  // the two rows never carry out of the product width
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_BITS:0] acc_sum;

  msl_scalar_add #(
      .WIDTH(PROD_BITS)
  ) u_add_parts (
      .in_x(even_parts),
      .in_y(odd_parts),
      .sum (parts_sum)
  );

  msl_scalar_add #(
      .WIDTH(WORD_BITS)
  ) u_add_acc (
      .in_x(acc_word),
      .in_y(s2_prod[WORD_BITS-1:0]),
      .sum (acc_sum)
  );

  // Stage 4, carry loop. The carry is kept in two parts, which the loop adds to
  // each other and then to the word.
  logic [WORD_BITS+1:0] s4_total;
  logic [1:0] carry_low;
  logic [DIGIT_BITS-1:0] carry_high;
  logic [1:0] loop_carry_low;
  logic [DIGIT_BITS-1:0] loop_carry_high;

  // The first word of a pass starts with no carry

  logic [DIGIT_BITS:0] loop_carry;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_BITS+2:0] s4_wide;  // a word sum and a carry never reach the top bit
  /* verilator lint_on UNUSEDSIGNAL */

  assign loop_carry = (DIGIT_BITS + 1)'(loop_carry_high) + (DIGIT_BITS + 1)'(loop_carry_low);

  msl_scalar_add #(
      .WIDTH(WORD_BITS + 2)
  ) u_add_carry (
      .in_x({1'b0, s3_sum}),
      .in_y((WORD_BITS + 2)'(loop_carry)),
      .sum (s4_wide)
  );

  assign s4_total = s4_wide[WORD_BITS+1:0];

  logic [4:0] pipe_busy;
  assign pipe_busy = {s0_valid, s1_valid, s2_valid, s3_valid, issue};

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      s0_valid <= 1'b0;
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s0_valid <= issue;
      s1_valid <= s0_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  logic s0_first;
  logic s1_first;
  logic s2_first;

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      m_prev     <= '0;
      s0_shifted <= '0;
      s0_rdigit  <= '0;
      s2_prod    <= '0;
      s3_sum     <= '0;
      s3_high    <= '0;
      carry_low  <= '0;
      carry_high <= '0;
      for (int unsigned j = 0; j < PARTS; j++) s1_part[j] <= '0;
    end else begin
      if (issue) begin
        m_prev     <= (iter == idx_t'(cur.words)) ? '0 : m_word;
        s0_shifted <= m_shifted;
        s0_rdigit  <= rword[DIGIT_BITS*pass+:DIGIT_BITS];
      end
      if (s0_valid) begin
        for (int unsigned j = 0; j < PARTS; j++) begin
          s1_part[j] <= s0_shifted[DIGIT_BITS*j+:DIGIT_BITS] * s0_rdigit;
        end
      end
      if (s1_valid) s2_prod <= parts_sum[PROD_BITS-1:0];
      if (s2_valid) begin
        s3_sum  <= acc_sum;
        s3_high <= s2_prod[PROD_BITS-1:WORD_BITS];
      end
      if (s3_valid) begin
        carry_low  <= s4_total[WORD_BITS+1:WORD_BITS];
        carry_high <= s3_high;
      end else begin
        carry_low  <= '0;
        carry_high <= '0;
      end
    end
    s0_iter  <= iter;
    s1_iter  <= s0_iter;
    s2_iter  <= s1_iter;
    s3_iter  <= s2_iter;
    s0_first <= (iter == '0);
    s1_first <= s0_first;
    s2_first <= s1_first;
    s3_first <= s2_first;
  end

  assign loop_carry_low  = s3_first ? '0 : carry_low;
  assign loop_carry_high = s3_first ? '0 : carry_high;

  // WORD OPERATIONS
  // Both take one add per cycle for WORD_BITS cycles, whatever the operands.
  // n' keeps s = (1 + x y) / 2^i and adds x whenever s is odd, so the bits
  // of y come out low first. The low product adds a << i for each set bit i of b.
  word_t                word_acc;
  word_t                word_addend;
  word_t                word_bits;
  logic  [BIT_BITS-1:0] word_step;
  logic                 word_pick;
  logic  [ WORD_BITS:0] word_sum;
  word_t                word_result;

  assign word_pick = (cur.op == SC_NINV) ? word_acc[0] : word_bits[0];
  msl_scalar_add #(
      .WIDTH(WORD_BITS)
  ) u_add_word (
      .in_x(word_acc),
      .in_y(word_pick ? word_addend : '0),
      .sum (word_sum)
  );
  assign word_result = (cur.op == SC_NINV) ? word_bits : word_acc;

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      word_acc    <= '0;
      word_addend <= '0;
      word_bits   <= '0;
    end else if (state == ST_WORD_RUN) begin
      if (cur.op == SC_NINV) begin
        word_acc  <= word_sum[WORD_BITS:1];
        word_bits <= {word_pick, word_bits[WORD_BITS-1:1]};
      end else begin
        word_acc    <= word_sum[WORD_BITS-1:0];
        word_addend <= word_addend << 1;
        word_bits   <= word_bits >> 1;
      end
    end else if (rd_valid_q[1] && word_op) begin
      if (rd_phase_q[1] == LD_K) begin
        word_addend <= ram.rd_data[0];
        word_acc    <= (cur.op == SC_NINV) ? word_t'(1) : '0;
        word_bits   <= '0;
      end else begin
        word_bits <= ram.rd_data[0];
      end
    end
  end

  logic word_store;

  assign word_store  = (state == ST_WORD_STORE);
  assign ram.wr_req  = word_store;
  assign ram.wr_addr = cur.src_m;

  always_comb begin
    ram.wr_mask = '0;
    ram.wr_data = '0;
    ram.wr_mask[0] = 1'b1;
    ram.wr_data[0] = word_result;
  end

  // CONTROL
  logic blind_done;
  assign blind_done = (state == ST_DRAIN) && (pipe_busy == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state       <= ST_IDLE;
      cur         <= '0;
      load_phase  <= LD_K;
      load_slice  <= '0;
      load_slices <= '0;
      pass        <= '0;
      iter        <= '0;
      word_step   <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (accept) begin
            cur <= new_cmd;
            load_phase <= LD_K;
            load_slice <= '0;
            load_slices <= slice_idx_t'((idx_t'(new_cmd.words) + idx_t'(CTX_BANKS - 1)) >>
                                        SLICE_BITS);
            pass <= '0;
            iter <= '0;
            word_step <= '0;
            if (new_cmd.op == SC_BLIND || new_cmd.op == SC_CLEAR) state <= ST_WAIT;
            if (new_cmd.op inside {SC_NINV, SC_LOWMUL}) state <= ST_WORD_LOAD;
          end
        end
        ST_WAIT: begin
          if (!tok_valid) state <= (cur.op == SC_BLIND) ? ST_LOAD : ST_IDLE;
        end
        ST_LOAD: begin
          if (ram.rd_gnt) begin
            unique case (load_phase)
              LD_K: begin
                if (load_slice == load_slices - slice_idx_t'(1)) begin
                  load_phase <= LD_R;
                  load_slice <= '0;
                end else begin
                  load_slice <= load_slice + slice_idx_t'(1);
                end
              end
              LD_R: load_phase <= LD_M;
              default: begin
                if (load_last) state <= ST_FILL;
                else load_slice <= load_slice + slice_idx_t'(1);
              end
            endcase
          end
        end
        ST_FILL: begin
          if (rd_valid_q[1] && rd_last_q[1]) state <= ST_MUL;
        end
        ST_WORD_LOAD: begin
          if (ram.rd_gnt) begin
            if (load_last) state <= ST_WORD_FILL;
            else load_phase <= LD_R;
          end
        end
        ST_WORD_FILL: begin
          if (rd_valid_q[1] && rd_last_q[1]) state <= ST_WORD_RUN;
        end
        ST_WORD_RUN: begin
          word_step <= word_step + BIT_BITS'(1);
          if (word_step == BIT_BITS'(WORD_BITS - 1)) state <= ST_WORD_STORE;
        end
        ST_WORD_STORE: begin
          if (ram.wr_gnt) state <= ST_IDLE;
        end
        ST_MUL: begin
          if (iter == idx_t'(cur.words)) begin
            iter <= '0;
            pass <= pass + PASS_BITS'(1);
            if (issue_last) state <= ST_DRAIN;
          end else begin
            iter <= iter + idx_t'(1);
          end
        end
        default: begin
          if (blind_done) state <= ST_IDLE;
        end
      endcase
    end
  end

  // REGISTER WRITES
  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      for (int unsigned r = 0; r < NUM_CTX; r++) begin
        for (int unsigned w = 0; w < REG_WORDS; w++) sreg[r][w] <= '0;
      end
      for (int unsigned w = 0; w < MAX_WORDS; w++) mbuf[w] <= '0;
      rword <= '0;
    end else begin
      if (state == ST_WAIT && cur.op == SC_BLIND && !tok_valid) begin
        for (int unsigned w = 0; w < REG_WORDS; w++) sreg[cur.reg_sel][w] <= '0;
      end
      if (rd_valid_q[1] && !word_op) begin
        for (int unsigned w = 0; w < MAX_WORDS; w++) begin
          if (slice_idx_t'(w / CTX_BANKS) == rd_slice_q[1]) begin
            if (rd_phase_q[1] == LD_K) begin
              sreg[cur.reg_sel][w] <= (idx_t'(w) < idx_t'(cur.words)) ?
                  ram.rd_data[w%CTX_BANKS] : '0;
            end
            if (rd_phase_q[1] == LD_M) begin
              mbuf[w] <= (idx_t'(w) < idx_t'(cur.words)) ? ram.rd_data[w%CTX_BANKS] : '0;
            end
          end
        end
        if (rd_phase_q[1] == LD_R) rword <= ram.rd_data[0];
      end
      if (s3_valid) begin
        for (int unsigned w = 0; w < REG_WORDS; w++) begin
          if (s3_iter == idx_t'(w)) sreg[cur.reg_sel][w] <= s4_total[WORD_BITS-1:0];
        end
      end
    end
  end

  // DIGIT EXTRACTION
  // D1 picks the word holding the window and the bit below it, D2 forms the
  // digit. The window position is public, the word is not, so only selects
  // touch the word. Word selects here are written as an OR of masked words,
  // which maps to a balanced tree rather than a chain of priority muxes.
  word_t                  d1_word;
  logic                   d1_below;
  sc_op_e                 d1_op;
  logic   [ BIT_BITS-1:0] d1_pos;
  tag_t                   d1_tag;
  logic   [WIDX_BITS-1:0] pick_index;
  word_t                  pick_word;
  logic                   pick_below;

  always_comb begin
    if (new_cmd.op == SC_BIT) begin
      pick_index = WIDX_BITS'(new_cmd.imm >> BIT_BITS);
    end else if (new_cmd.op == SC_PAIR) begin
      pick_index = WIDX_BITS'(new_cmd.imm >> PAIR_BITS);
    end else begin
      pick_index = WIDX_BITS'(new_cmd.imm >> NIB_BITS);
    end
    pick_word  = '0;
    pick_below = 1'b0;
    for (int unsigned w = 0; w < REG_WORDS; w++) begin
      pick_word = pick_word | (sreg[new_cmd.reg_sel][w] & {WORD_BITS{pick_index == WIDX_BITS'(w)}});
      pick_below = pick_below |
          (sreg[new_cmd.reg_sel][w][WORD_BITS-1] && pick_index == WIDX_BITS'(w + 1));
    end
  end

  logic tok_move;
  logic tok_take;

  assign tok_take = tok_valid && digit.ready;
  assign tok_move = d1_valid && !tok_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      d1_valid <= 1'b0;
    end else if (accept && new_cmd.op inside {SC_DIGIT, SC_NIBBLE, SC_BIT, SC_PAIR}) begin
      d1_valid <= 1'b1;
    end else if (tok_move) begin
      d1_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      d1_op    <= SC_CLEAR;
      d1_pos   <= '0;
      d1_tag   <= '0;
      d1_word  <= '0;
      d1_below <= 1'b0;
    end else if (accept) begin
      d1_op    <= new_cmd.op;
      d1_pos   <= new_cmd.imm[BIT_BITS-1:0];
      d1_tag   <= new_cmd.tag;
      d1_word  <= pick_word;
      d1_below <= pick_below;
    end
  end

  // Booth digit -8 b3 + 4 b2 + 2 b1 + b0 + b(-1)
  logic   [4:0] window;
  logic   [3:0] low_sum;
  digit_t       d2_digit;
  logic         d2_bit;

  always_comb begin
    logic [  WORD_BITS:0] extended;
    logic [ NIB_BITS-1:0] nibble;
    logic [PAIR_BITS-1:0] pair;
    extended = {d1_word, d1_below};
    nibble   = d1_pos[NIB_BITS-1:0];
    pair     = d1_pos[PAIR_BITS-1:0];
    window   = extended[4*nibble+:5];
    low_sum  = {1'b0, window[3:1]} + 4'(window[0]);
    d2_digit = '0;
    d2_bit   = 1'b0;
    unique case (d1_op)
      SC_DIGIT: begin
        d2_digit.negative  = window[4] && (low_sum != 4'd8);
        d2_digit.magnitude = window[4] ? 4'd8 - low_sum : low_sum;
      end
      SC_NIBBLE: begin
        d2_digit.magnitude = window[4:1];
      end
      SC_PAIR: begin
        d2_digit.magnitude = {2'b00, d1_word[2*pair+:2]};
      end
      default: begin
        d2_bit = d1_word[d1_pos];
      end
    endcase
  end

  tag_t tok_tag;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      tok_valid <= 1'b0;
    end else if (tok_move) begin
      tok_valid <= 1'b1;
    end else if (tok_take) begin
      tok_valid <= 1'b0;
    end
  end

  // The token is cleared once taken so no digit stays behind
  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      digit.digit     <= '0;
      digit.bit_value <= 1'b0;
      tok_tag         <= '0;
    end else if (tok_move) begin
      digit.digit     <= d2_digit;
      digit.bit_value <= d2_bit;
      tok_tag         <= d1_tag;
    end else if (tok_take) begin
      digit.digit     <= '0;
      digit.bit_value <= 1'b0;
    end
  end

  assign digit.valid = tok_valid;

  // EVENTS
  logic rel_now;
  tag_t rel_now_tag;
  logic wb_now;
  tag_t wb_now_tag;

  always_comb begin
    rel_now     = 1'b0;
    rel_now_tag = new_cmd.tag;
    wb_now      = 1'b0;
    wb_now_tag  = cur.tag;
    if (accept && !(new_cmd.op inside {SC_BLIND, SC_NINV, SC_LOWMUL})) rel_now = 1'b1;
    if ((state == ST_LOAD || state == ST_WORD_LOAD) && ram.rd_gnt && load_last) begin
      rel_now     = 1'b1;
      rel_now_tag = cur.tag;
    end
    if (blind_done || (state == ST_WAIT && cur.op == SC_CLEAR && !tok_valid)) wb_now = 1'b1;
    if (state == ST_WORD_STORE && ram.wr_gnt) wb_now = 1'b1;
    if (tok_take) begin
      wb_now     = 1'b1;
      wb_now_tag = tok_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      cmd.rel_valid <= 1'b0;
      cmd.wb_valid  <= 1'b0;
    end else begin
      cmd.rel_valid <= rel_now;
      cmd.wb_valid  <= wb_now;
    end
    cmd.rel_tag <= rel_now_tag;
    cmd.wb_tag  <= wb_now_tag;
  end

  assign cmd.flag_valid = 1'b0;
  assign cmd.flag = 1'b0;

  assign idle = (state == ST_IDLE) && !d1_valid && !tok_valid;

endmodule
