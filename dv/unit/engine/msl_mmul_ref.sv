// Behavioral Montgomery multiplier for the sequencer bench, with the ports of msl_mmul
module msl_mmul
  import msl_pkg::*;
#(
    parameter int unsigned WORD_BITS = 64,
    parameter int unsigned LANES = 8,
    // Slot sizes of msl_mmul, which the model does not need
    parameter int unsigned SMALL_SLOTS = 12,
    parameter int unsigned LARGE_SLOTS = 2,
    parameter int unsigned SMALL_WORDS = 16,
    parameter int unsigned MAX_WORDS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    msl_unit_if.unit cmd,
    msl_ram_port_if.client ram,
    msl_fwd_if.mul fwd,
    msl_modc_if.mul modc,
    output logic idle
);

  localparam int unsigned LATENCY = 40;  // operands in to result out
  localparam int unsigned QUEUE = 10;
  localparam int unsigned WIDE = 1280;

  typedef logic [WIDE-1:0] wide_t;
  typedef logic [CTX_BANKS-1:0][WORD_BITS-1:0] slice_t;

  typedef struct {
    mul_cmd_t    cmd;
    logic [639:0] value;
    longint unsigned due;
  } result_t;

  mul_cmd_t                waiting      [$];
  result_t                 results      [$];
  logic            [639:0] modulus      [2];
  logic            [639:0] minus_inverse[2];  // -N^-1 mod R
  words_t                  mod_words    [2];
  longint unsigned         now = 0;

  // Loader: one command at a time, A then B, two cycles from grant to data
  typedef enum logic [2:0] {
    LD_IDLE,
    LD_A,
    LD_A_WAIT,
    LD_B,
    LD_B_WAIT
  } load_e;

  load_e            load_state;
  mul_cmd_t         load_cmd;
  logic     [639:0] operand_a;
  logic     [639:0] operand_b;
  int               wait_cycles;
  logic             a_forwarded;
  logic             b_forwarded;

  assign idle = (waiting.size() == 0) && (results.size() == 0) && (load_state == LD_IDLE);
  assign cmd.ready = rst_n && !abort && (waiting.size() + results.size() < QUEUE) &&
      ((cmd.cmd.op != MUL_CLEAR && cmd.cmd.op != MUL_LDMOD) || idle);
  assign cmd.flag_valid = 1'b0;
  assign cmd.flag = 1'b0;

  function automatic logic [639:0] lanes_value(input slice_t data, input int count);
    logic [639:0] value;
    value = '0;
    for (int k = 0; k < count && k < CTX_BANKS; k++) value[64*k+:64] = data[k];
    return value;
  endfunction

  function automatic logic found_result(input ctx_addr_t addr, output logic [639:0] value);
    value = '0;
    foreach (results[i]) begin
      if (results[i].cmd.op == MUL_AB && results[i].cmd.dst == addr) begin
        value = results[i].value;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [639:0] montgomery(input logic [639:0] a, input logic [639:0] b,
                                              input logic sel, input words_t words);
    wide_t t;
    wide_t m;
    wide_t r_mask;
    int rbits;
    rbits = 64 * int'(words) + 2;
    r_mask = (wide_t'(1) << rbits) - 1;
    t = wide_t'(a) * wide_t'(b);
    m = ((t & r_mask) * wide_t'(minus_inverse[sel])) & r_mask;
    t = (t + m * wide_t'(modulus[sel])) >> rbits;
    return t[639:0];
  endfunction

  function automatic logic [639:0] select_rule(input logic [639:0] p, input logic [639:0] c,
                                               input logic sub, input logic sel);
    logic signed [641:0] n2;
    logic signed [641:0] v;
    n2 = 642'(modulus[sel]) << 1;
    if (!sub) begin
      v = 642'(p) + 642'(c) - n2;
      if (v < 0) v = v + n2;
    end else begin
      v = 642'(p) - 642'(c);
      if (v < 0) v = v + n2;
    end
    return v[639:0];
  endfunction

  logic rd_req;
  ctx_addr_t rd_addr;
  logic [CTX_BANKS-1:0] rd_mask;

  always_comb begin
    rd_req  = (load_state == LD_A) || (load_state == LD_B);
    rd_addr = (load_state == LD_A) ? load_cmd.src_a : load_cmd.src_b;
    rd_mask = '0;
    for (int k = 0; k < CTX_BANKS; k++) begin
      if (load_cmd.op == MUL_LDMOD)
        rd_mask[k] = (load_state == LD_A) ? (k < int'(load_cmd.words)) : (k == 0);
      else rd_mask[k] = (k <= int'(load_cmd.words));
    end
  end

  assign ram.rd_req  = rd_req;
  assign ram.rd_addr = rd_addr;
  assign ram.rd_mask = rd_mask;

  // Writer: oldest result first, when due
  logic wr_req;
  result_t head;
  slice_t head_data;

  always_comb begin
    wr_req = 1'b0;
    head = '{cmd: '0, value: '0, due: 0};
    head_data = '0;
    if (results.size() != 0) begin
      head   = results[0];
      wr_req = (head.due <= now);
      for (int k = 0; k < CTX_BANKS; k++) head_data[k] = head.value[64*k+:64];
    end
  end

  assign ram.wr_req  = wr_req && head.cmd.op == MUL_AB && !abort;
  assign ram.wr_addr = head.cmd.dst;
  assign ram.wr_data = head_data;
  always_comb begin
    for (int k = 0; k < CTX_BANKS; k++) ram.wr_mask[k] = (k <= int'(head.cmd.words));
  end
  assign fwd.valid = wr_req && head.cmd.op != MUL_AB && !abort;
  assign fwd.cmd   = head.cmd;
  assign fwd.data  = head_data;
  assign fwd.beat  = '0;
  assign fwd.last  = 1'b1;

  always_ff @(posedge clk) begin
    if (modc.rd_valid) begin
      for (int k = 0; k < CTX_BANKS; k++) begin
        modc.rd_data[k] <= (modc.slice == 0) ? modulus[modc.mod_sel][64*k+:64] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [639:0] value;
    cmd.rel_valid <= 1'b0;
    cmd.wb_valid <= 1'b0;
    now <= now + 1;
    if (!rst_n || abort) begin
      waiting.delete();
      results.delete();
      load_state <= LD_IDLE;
      if (!rst_n) begin
        modulus[0] <= '0;
        modulus[1] <= '0;
        minus_inverse[0] <= '0;
        minus_inverse[1] <= '0;
      end
    end else begin
      if (cmd.valid && cmd.ready) begin
        if (cmd.cmd.op == MUL_CLEAR) begin
          modulus[0] <= '0;
          modulus[1] <= '0;
          minus_inverse[0] <= '0;
          minus_inverse[1] <= '0;
        end else begin
          waiting.push_back(cmd.cmd);
        end
      end

      unique case (load_state)
        LD_IDLE: begin
          if (waiting.size() != 0) begin
            load_cmd <= waiting[0];
            void'(waiting.pop_front());
            a_forwarded <= 1'b0;
            b_forwarded <= 1'b0;
            load_state  <= LD_A;
          end
        end
        LD_A: begin
          if (load_cmd.op != MUL_LDMOD && found_result(load_cmd.src_a, value)) begin
            operand_a   <= value;
            a_forwarded <= 1'b1;
            load_state  <= LD_B;
          end else if (ram.rd_gnt) begin
            wait_cycles <= 2;
            load_state  <= LD_A_WAIT;
          end
        end
        LD_A_WAIT: begin
          if (wait_cycles == 1) begin
            operand_a <= lanes_value(
                ram.rd_data,
                (load_cmd.op == MUL_LDMOD) ? int'(load_cmd.words) : int'(load_cmd.words) + 1
            );
            load_state <= LD_B;
          end
          wait_cycles <= wait_cycles - 1;
        end
        LD_B: begin
          if (load_cmd.op != MUL_LDMOD && found_result(load_cmd.src_b, value)) begin
            operand_b   <= value;
            b_forwarded <= 1'b1;
            load_state  <= LD_B_WAIT;
            wait_cycles <= 0;
          end else if (ram.rd_gnt) begin
            wait_cycles <= 2;
            load_state <= LD_B_WAIT;
            cmd.rel_valid <= 1'b1;
            cmd.rel_tag <= load_cmd.tag;
          end
        end
        default: begin
          if (wait_cycles <= 1) begin
            logic [639:0] b_value;
            b_value = b_forwarded ? operand_b :
                lanes_value(ram.rd_data, (load_cmd.op == MUL_LDMOD) ? 1 : int'(load_cmd.words) + 1);
            if (b_forwarded) begin
              cmd.rel_valid <= 1'b1;
              cmd.rel_tag   <= load_cmd.tag;
            end
            if (load_cmd.op == MUL_LDMOD) begin
              wide_t x;
              wide_t n;
              wide_t r_mask;
              n = wide_t'(operand_a);
              r_mask = (wide_t'(1) << (64 * int'(load_cmd.words) + 2)) - 1;
              x = wide_t'(b_value[63:0]);
              for (int step = 0; step < 5; step++) x = (x * (wide_t'(2) + n * x)) & r_mask;
              modulus[load_cmd.mod_sel] <= operand_a;
              minus_inverse[load_cmd.mod_sel] <= x[639:0];
              mod_words[load_cmd.mod_sel] <= load_cmd.words;
            end else begin
              result_t item;
              logic [639:0] product;
              product = montgomery(operand_a, b_value, load_cmd.mod_sel, load_cmd.words);
              item.cmd = load_cmd;
              item.value = product;
              item.due = now + LATENCY;
              results.push_back(item);
            end
            load_state <= LD_IDLE;
          end
          wait_cycles <= wait_cycles - 1;
        end
      endcase

      if (results.size() != 0 && wr_req &&
          ((head.cmd.op == MUL_AB && ram.wr_gnt) || (head.cmd.op != MUL_AB && fwd.ready))) begin
        if (head.cmd.op == MUL_AB) begin
          cmd.wb_valid <= 1'b1;
          cmd.wb_tag   <= head.cmd.tag;
        end
        void'(results.pop_front());
      end
    end
  end

endmodule
