// Engine stand-in for the dispatcher bench: context memory, staging port and a fixed-length program
module tb_engine_model
  import msl_pkg::*;
  import msl_dispatch_pkg::*;
  import tb_dispatch_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           msl_eng_if.engine eng,
    output logic             conflict,
    output logic [NUM_CTX-1:0] zeroed,  // cleared since the last staging write
    output logic [63:0]      snap[CTX_WORDS],  // context as it was started
    output int               starts
);

  localparam int unsigned ZEROIZE_CYCLES = 128;
  localparam int unsigned RUN_BASE = 200;
  localparam int unsigned LONG_RUN = 200_000;  // low bytes FF00, standing in for an RSA job

  logic [63:0] mem[NUM_CTX][CTX_WORDS];
  int zero_left[NUM_CTX];
  logic rd_valid_1;
  logic rd_ctx_1;
  ctx_addr_t rd_addr_1;
  logic last_ctx;

  // Results, by opcode: ECDSA_SIGN returns the staged key as r and e as s,
  // EC_KEYGEN the key and input field 0, ECDH and X25519 input field 0, and
  // the RSA programs leave m in place as the result. An RSA KEY_LOAD writes
  // load_word() values to the n' and R^2 places and scribbles over the work
  // area. The low byte of the control word (word 0, or word 0 of N for
  // KEY_LOAD) selects a failing status for the status tests.
  task automatic finish(input logic c);
    logic entropy_ok;
    eng_status_e result;
    opcode_e op;
    size_e size;
    int count;
    int s;
    logic [63:0] control;
    ctx_addr_t base;
    op = eng.ctx_op[c];
    size = eng.ctx_size[c];
    count = int'(entropy_words(op, size));
    base = entropy_base(op);
    entropy_ok = 1'b1;
    s = int'(size_words(size));
    for (int k = 0; k < count; k++) begin
      if (mem[c][base+k][63:48] != 16'hE17E) entropy_ok = 1'b0;
      if (k > 0 && mem[c][base+k] != mem[c][base+k-1] + 64'd1) entropy_ok = 1'b0;
    end
    if (!(op inside {OP_RSA_CRT_SIGN, OP_RSA_PUBLIC, OP_KEY_LOAD}) && mem[c][base+count] != '0) entropy_ok = 1'b0;
    control = control_word(c, op);
    case (control[7:0])
      8'hF1:   result = ENG_FAULT;
      8'hF2:   result = ENG_ZERO_RESULT;
      8'hF3:   result = ENG_SIG_INVALID;
      8'hF4:   result = ENG_INVALID_INPUT;
      default: result = entropy_ok ? ENG_OK : ENG_FAULT;
    endcase
    for (int k = 0; k < EC_FIELD_STRIDE; k++) begin
      case (op)
        OP_ECDSA_SIGN, OP_EC_KEYGEN: begin
          mem[c][EC_OUT_BASE+k] = mem[c][EC_KEY_BASE+k];
          mem[c][EC_OUT_BASE+EC_FIELD_STRIDE+k] = mem[c][EC_IN_BASE+k];
        end
        OP_ECDH, OP_X25519: mem[c][EC_OUT_BASE+k] = mem[c][EC_IN_BASE+k];
        default: ;
      endcase
    end
    if (op == OP_KEY_LOAD) begin
      for (int k = 0; k < 3; k++) mem[c][148+k] = load_word(k, 0);
      for (int w = 0; w < s; w++) mem[c][RSA_R2N_BASE+w] = load_word(3, w);
      for (int w = 0; w < s / 2; w++) begin
        mem[c][RSA_R2P_BASE+w] = load_word(4, w);
        mem[c][RSA_R2Q_BASE+w] = load_word(5, w);
      end
      for (int a = 344; a < 864; a++) mem[c][a] = {16'hBAD0, 48'(a)};
    end
    eng.done <= 1'b1;
    eng.done_ctx <= c;
    eng.done_status <= result;
  endtask

  function automatic logic [63:0] control_word(input logic c, input opcode_e op);
    return (op == OP_KEY_LOAD) ? mem[c][RSA_N_BASE] : mem[c][EC_IN_BASE];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      eng.start <= 1'b0;
      eng.start_ctx <= 1'b0;
      eng.busy <= 1'b0;
      eng.run_ctx <= 1'b0;
      eng.done <= 1'b0;
      eng.done_ctx <= 1'b0;
      eng.done_status <= ENG_OK;
      eng.remaining <= '0;
      eng.zeroize_done <= '0;
      eng.st_rd_data <= '0;
      rd_valid_1 <= 1'b0;
      conflict <= 1'b0;
      starts <= 0;
      last_ctx <= 1'b1;
      zeroed <= '0;
      for (int c = 0; c < NUM_CTX; c++) zero_left[c] = 0;
    end else begin
      eng.start <= 1'b0;
      eng.done <= 1'b0;
      eng.zeroize_done <= '0;

      // STAGING WRITES
      if (eng.st_wr_valid) begin
        if (eng.busy && eng.run_ctx == eng.st_wr_ctx) conflict <= 1'b1;
        zeroed[eng.st_wr_ctx] <= 1'b0;
        for (int k = 0; k < CTX_BANKS; k++)
        if (eng.st_wr_mask[k]) mem[eng.st_wr_ctx][eng.st_wr_addr+k] = eng.st_wr_data[k];
      end

      // STAGING READS, TWO CYCLES
      rd_valid_1 <= eng.st_rd_valid;
      rd_ctx_1   <= eng.st_rd_ctx;
      rd_addr_1  <= eng.st_rd_addr;
      if (eng.st_rd_valid && eng.busy && eng.run_ctx == eng.st_rd_ctx) conflict <= 1'b1;
      if (rd_valid_1) begin
        for (int k = 0; k < CTX_BANKS; k++) eng.st_rd_data[k] <= mem[rd_ctx_1][rd_addr_1+k];
      end else begin
        eng.st_rd_data <= '0;
      end

      // ZEROIZE
      for (int c = 0; c < NUM_CTX; c++) begin
        if (eng.zeroize[c]) begin
          if (eng.busy && eng.run_ctx == 1'(c)) conflict <= 1'b1;
          zero_left[c] = ZEROIZE_CYCLES;
        end else if (zero_left[c] > 0) begin
          zero_left[c]--;
          if (zero_left[c] == 0) begin
            for (int a = 0; a < CTX_WORDS; a++) mem[c][a] = '0;
            eng.zeroize_done[c] <= 1'b1;
            zeroed[c] <= 1'b1;
          end
        end
      end

      // PROGRAM
      if (eng.busy) begin
        if (eng.abort) begin
          eng.busy <= 1'b0;
          eng.remaining <= '0;
          eng.done <= 1'b1;
          eng.done_ctx <= eng.run_ctx;
          eng.done_status <= ENG_ABORTED;
        end else if (eng.remaining == 1) begin
          eng.busy <= 1'b0;
          eng.remaining <= '0;
          finish(eng.run_ctx);
        end else begin
          eng.remaining <= eng.remaining - 1'b1;
        end
      end else if (!eng.done) begin
        for (int i = 0; i < NUM_CTX; i++) begin
          logic c;
          logic [63:0] control;
          c = last_ctx ^ 1'(i + 1);
          if (eng.ctx_ready[c] && !eng.start && !eng.busy) begin
            eng.start <= 1'b1;
            eng.start_ctx <= c;
            eng.busy <= 1'b1;
            eng.run_ctx <= c;
            snap <= mem[c];
            starts <= starts + 1;
            control = control_word(c, eng.ctx_op[c]);
            if (control[15:0] == 16'hFF00) eng.remaining <= REMAINING_BITS'(LONG_RUN);
            else eng.remaining <= REMAINING_BITS'(RUN_BASE + 64 * int'(control[15:8]));
            last_ctx <= c;
            break;
          end
        end
      end
    end
  end

endmodule
