// Two full-size engines signing with different keys and entropy, whose control must match every cycle
`include "msl_ct_bundle.svh"
module msl_ct_pair_tb;
  import msl_pkg::*;
  import msl_ossl_pkg::*;

  localparam int WORD_BITS = 64;
  localparam int LANES = 8;
  localparam int FIELD_WORDS = 4;
  localparam int SIGN_ENTROPY_WORDS = 6;
  localparam int RESET_CYCLES = 16;
  localparam int ST_RD_LATENCY = 2;
  localparam longint unsigned JOB_TIMEOUT = 180_000;
  localparam int FULL_PAIRS = 6;
  localparam int SHORT_PAIRS = 3;

  typedef logic [63:0] words_q[$];

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;
  int mismatches;
  p256_t order;

  msl_eng_if #(.WORD_BITS(WORD_BITS)) eng_a ();
  msl_eng_if #(.WORD_BITS(WORD_BITS)) eng_b ();

  msl_engine #(
      .WORD_BITS(WORD_BITS),
      .LANES    (LANES)
  ) u_engine_a (
      .clk  (clk),
      .rst_n(rst_n),
      .eng  (eng_a)
  );

  msl_engine #(
      .WORD_BITS(WORD_BITS),
      .LANES    (LANES)
  ) u_engine_b (
      .clk  (clk),
      .rst_n(rst_n),
      .eng  (eng_b)
  );

  // 400 MHz
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // PAIR SET
  // The short set puts the key and entropy edges of the full set side by side in fewer pairs,
  // so every edge value still runs. +pairs=full runs the six pairs one edge at a time.
  typedef enum {
    KEY_RANDOM,
    KEY_ONE,
    KEY_N_LESS_1,
    KEY_N_LESS_2,
    KEY_PATTERN
  } key_e;

  typedef enum {
    ENTROPY_RANDOM,
    ENTROPY_ONES,
    ENTROPY_ZERO
  } entropy_e;

  bit full_set;
  int num_pairs;
  string set_name;
  longint unsigned run_limit = JOB_TIMEOUT;

  initial begin
    if (!$value$plusargs("pairs=%s", set_name)) set_name = "short";
    if (set_name != "short" && set_name != "full")
      $fatal(1, "+pairs= must be short or full, not '%s'", set_name);
    full_set  = set_name == "full";
    num_pairs = full_set ? FULL_PAIRS : SHORT_PAIRS;
    run_limit = longint'(num_pairs + 1) * JOB_TIMEOUT;
  end

  function automatic key_e key_kind(input int pair, input bit second);
    if (full_set) begin
      case (pair)
        1: return second ? KEY_N_LESS_1 : KEY_ONE;
        2: return second ? KEY_ONE : KEY_N_LESS_2;
        3: return second ? KEY_PATTERN : KEY_N_LESS_1;
        default: return KEY_RANDOM;
      endcase
    end
    case (pair)
      0: return second ? KEY_N_LESS_1 : KEY_ONE;
      1: return second ? KEY_PATTERN : KEY_N_LESS_2;
      default: return KEY_RANDOM;
    endcase
  endfunction

  function automatic entropy_e entropy_kind(input int pair, input bit second);
    if (full_set) begin
      case (pair)
        4: return second ? ENTROPY_ZERO : ENTROPY_ONES;
        5: return second ? ENTROPY_ONES : ENTROPY_RANDOM;
        default: return ENTROPY_RANDOM;
      endcase
    end
    case (pair)
      0: return second ? ENTROPY_ZERO : ENTROPY_ONES;
      1: return second ? ENTROPY_ONES : ENTROPY_RANDOM;
      default: return ENTROPY_RANDOM;
    endcase
  endfunction

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > run_limit) begin
      $display("TEST ct_pair_watchdog FAIL no end after %0d cycles", run_limit);
      $finish;
    end
  end

  // MITER
  `MSL_CT_BANKS(banks_a, u_engine_a, $clog2(CTX_WORDS / CTX_BANKS))
  `MSL_CT_BANKS(banks_b, u_engine_b, $clog2(CTX_WORDS / CTX_BANKS))

  logic [$bits({`MSL_CT_CONTROL(u_engine_a), banks_a})-1:0] control_a;
  logic [$bits({`MSL_CT_CONTROL(u_engine_b), banks_b})-1:0] control_b;

  assign control_a = {`MSL_CT_CONTROL(u_engine_a), banks_a};
  assign control_b = {`MSL_CT_CONTROL(u_engine_b), banks_b};

  control_equal :
  assert property (@(posedge clk) disable iff (!rst_n) control_a == control_b)
  else begin
    mismatches++;
    if (mismatches <= 4)
      $display("cycle %0d: control differs, a %h b %h", cycle, control_a, control_b);
  end

  // STAGING
  // Both engines see the same valids, addresses and masks; only the data differs.
  task automatic write_words(input int ctx, input ctx_addr_t addr, input words_q words_a,
                             input words_q words_b);
    int next = 0;
    while (next < words_a.size()) begin
      eng_a.st_wr_valid = 1'b1;
      eng_a.st_wr_ctx   = ctx[0];
      eng_a.st_wr_addr  = addr + ctx_addr_t'(next);
      eng_a.st_wr_mask  = '0;
      eng_a.st_wr_data  = '0;
      eng_b.st_wr_data  = '0;
      for (int lane = 0; lane < CTX_BANKS && next + lane < words_a.size(); lane++) begin
        eng_a.st_wr_mask[lane] = 1'b1;
        eng_a.st_wr_data[lane] = words_a[next+lane];
        eng_b.st_wr_data[lane] = words_b[next+lane];
      end
      next += CTX_BANKS;
      @(negedge clk);
    end
    eng_a.st_wr_valid = 1'b0;
    eng_a.st_wr_mask  = '0;
  endtask

  task automatic read_words(input int ctx, input ctx_addr_t addr, input int count,
                            output words_q words_a, output words_q words_b);
    int rows = (count + CTX_BANKS - 1) / CTX_BANKS;
    words_a.delete();
    words_b.delete();
    for (int step = 0; step < rows + ST_RD_LATENCY; step++) begin
      if (step >= ST_RD_LATENCY) begin
        for (int lane = 0; lane < CTX_BANKS; lane++) begin
          if (words_a.size() < count) begin
            words_a.push_back(eng_a.st_rd_data[lane]);
            words_b.push_back(eng_b.st_rd_data[lane]);
          end
        end
      end
      eng_a.st_rd_valid = step < rows;
      eng_a.st_rd_ctx   = ctx[0];
      eng_a.st_rd_addr  = addr + ctx_addr_t'(CTX_BANKS * step);
      @(negedge clk);
    end
    eng_a.st_rd_valid = 1'b0;
  endtask

  // Every dispatcher output of engine b but the write data follows engine a
  always_comb begin
    eng_b.ctx_ready   = eng_a.ctx_ready;
    eng_b.ctx_op      = eng_a.ctx_op;
    eng_b.ctx_size    = eng_a.ctx_size;
    eng_b.abort       = eng_a.abort;
    eng_b.st_wr_valid = eng_a.st_wr_valid;
    eng_b.st_wr_ctx   = eng_a.st_wr_ctx;
    eng_b.st_wr_addr  = eng_a.st_wr_addr;
    eng_b.st_wr_mask  = eng_a.st_wr_mask;
    eng_b.st_rd_valid = eng_a.st_rd_valid;
    eng_b.st_rd_ctx   = eng_a.st_rd_ctx;
    eng_b.st_rd_addr  = eng_a.st_rd_addr;
    eng_b.zeroize     = eng_a.zeroize;
  end

  // JOB VALUES
  function automatic p256_t random_value();
    p256_t value;
    for (int w = 0; w < 8; w++) value[32*w+:32] = $urandom();
    return value;
  endfunction

  function automatic p256_t random_scalar();
    return p256_t'(random_value() % (order - 1)) + 1;
  endfunction

  function automatic words_q field_words(input p256_t value);
    words_q words;
    for (int w = 0; w < FIELD_WORDS; w++) words.push_back(value[64*w+:64]);
    words.push_back(64'h0);
    return words;
  endfunction

  // Keys and blinding words of each pair
  function automatic void pick_key(input key_e kind, output p256_t d);
    case (kind)
      KEY_ONE:      d = 1;
      KEY_N_LESS_1: d = order - 1;
      KEY_N_LESS_2: d = order - 2;
      KEY_PATTERN:  d = {64'h0, {3{64'h5555555555555555}}};
      default:      d = random_scalar();
    endcase
  endfunction

  function automatic void pick_entropy(input entropy_e kind, output words_q words);
    words.delete();
    for (int w = 0; w < SIGN_ENTROPY_WORDS; w++) begin
      case (kind)
        ENTROPY_ONES: words.push_back('1);
        ENTROPY_ZERO: words.push_back(64'h0);
        default:      words.push_back({$urandom(), $urandom()});
      endcase
    end
  endfunction

  // RESULTS
  function automatic p256_t words_value(input words_q words);
    p256_t value;
    for (int w = 0; w < FIELD_WORDS; w++) value[64*w+:64] = words[w];
    return value;
  endfunction

  function automatic int check_signature(input string label, input p256_t d, input p256_t e,
                                         input words_q r_words, input words_q s_words);
    p256_t qx;
    p256_t qy;
    if (p256_pubkey(d, qx, qy) != 0) begin
      $display("pair %s: public key failed in the reference", label);
      return 1;
    end
    if (p256_verify(qx, qy, e, words_value(r_words), words_value(s_words)) != 1) begin
      $display("pair %s: signature does not verify", label);
      return 1;
    end
    return 0;
  endfunction

  // TEST
  initial begin
    p256_t d_a, d_b, e;
    words_q ent_a, ent_b, r_a, r_b, s_a, s_b;
    longint unsigned start_cycle;
    longint unsigned cycles[$];
    int seed;
    int ctx;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    mismatches = 0;
    if (p256_order(order) != 0) begin
      $display("TEST ct_pair FAIL group order unavailable from the reference library");
      $finish;
    end

    rst_n = 1'b0;
    eng_a.ctx_ready = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      eng_a.ctx_op[c]   = OP_ECDSA_SIGN;
      eng_a.ctx_size[c] = SZ_P256;
    end
    eng_a.abort = 1'b0;
    eng_a.st_wr_valid = 1'b0;
    eng_a.st_wr_ctx = 1'b0;
    eng_a.st_wr_addr = '0;
    eng_a.st_wr_mask = '0;
    eng_a.st_wr_data = '0;
    eng_b.st_wr_data = '0;
    eng_a.st_rd_valid = 1'b0;
    eng_a.st_rd_ctx = 1'b0;
    eng_a.st_rd_addr = '0;
    eng_a.zeroize = '0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int pair = 0; pair < num_pairs; pair++) begin
      ctx = pair % NUM_CTX;
      e   = random_value();
      pick_key(key_kind(pair, 1'b0), d_a);
      pick_key(key_kind(pair, 1'b1), d_b);
      pick_entropy(entropy_kind(pair, 1'b0), ent_a);
      pick_entropy(entropy_kind(pair, 1'b1), ent_b);

      write_words(ctx, EC_IN_BASE, field_words(e), field_words(e));
      write_words(ctx, EC_KEY_BASE, field_words(d_a), field_words(d_b));
      write_words(ctx, EC_ENT_BASE, ent_a, ent_b);

      eng_a.ctx_ready[ctx] = 1'b1;
      while (!eng_a.start) @(negedge clk);
      eng_a.ctx_ready[ctx] = 1'b0;
      start_cycle = cycle;
      while (!eng_a.done && cycle - start_cycle < JOB_TIMEOUT) @(negedge clk);
      if (!eng_a.done || !eng_b.done) begin
        $display("pair %0d: no done within %0d cycles", pair, JOB_TIMEOUT);
        errors++;
        break;
      end
      cycles.push_back(cycle - start_cycle);
      if (eng_a.done_status != ENG_OK || eng_b.done_status != ENG_OK) begin
        $display("pair %0d: status %s and %s", pair, eng_a.done_status.name(),
                 eng_b.done_status.name());
        errors++;
      end
      @(negedge clk);

      read_words(ctx, EC_OUT_BASE, FIELD_WORDS, r_a, r_b);
      read_words(ctx, EC_OUT_BASE + EC_FIELD_STRIDE, FIELD_WORDS, s_a, s_b);
      errors += check_signature($sformatf("%0d a", pair), d_a, e, r_a, s_a);
      errors += check_signature($sformatf("%0d b", pair), d_b, e, r_b, s_b);
      if (words_value(r_a) == words_value(r_b)) begin
        $display("pair %0d: both engines returned the same r, the secrets did not differ", pair);
        errors++;
      end
      $display("pair %0d: %0d cycles, d_a %h d_b %h", pair, cycles[$], d_a, d_b);
    end

    if (cycles.size() == num_pairs) begin
      foreach (cycles[i]) begin
        if (cycles[i] != cycles[0]) begin
          $display("pair %0d took %0d cycles, pair 0 took %0d", i, cycles[i], cycles[0]);
          errors++;
        end
      end
    end

    if (mismatches != 0) begin
      $display("TEST ct_pair_control FAIL control differed in %0d cycles", mismatches);
    end else begin
      $display("TEST ct_pair_control PASS");
    end
    if (errors != 0 || cycles.size() != num_pairs) begin
      $display("TEST ct_pair_signatures FAIL %0d errors over %0d of %0d pairs (%s set)", errors,
               cycles.size(), num_pairs, set_name);
    end else begin
      $display("TEST ct_pair_signatures PASS %0d pairs (%s set), %0d cycles each", num_pairs,
               set_name, cycles[0]);
    end
    $finish;
  end

endmodule
