// Operand RAM of one engine with two contexts of eight banks, shared by the engine units and staging
module msl_opram
  import msl_pkg::*;
#(
    parameter int unsigned WORD_BITS = 64,
    parameter int unsigned ROWS = CTX_WORDS / CTX_BANKS  // address bits above the row are ignored
) (
    input logic clk,
    input logic rst_n,
    input logic engine_ctx,

    msl_ram_port_if.ram mul_port,
    msl_ram_port_if.ram as_port,
    msl_ram_port_if.ram sc_port,

    input  logic                                     st_wr_valid,
    input  logic                                     st_wr_ctx,
    input  ctx_addr_t                                st_wr_addr,
    input  logic      [CTX_BANKS-1:0]                st_wr_mask,
    input  logic      [CTX_BANKS-1:0][WORD_BITS-1:0] st_wr_data,
    input  logic                                     st_rd_valid,
    input  logic                                     st_rd_ctx,
    input  ctx_addr_t                                st_rd_addr,
    output logic      [CTX_BANKS-1:0][WORD_BITS-1:0] st_rd_data,
    input  logic      [  NUM_CTX-1:0]                zeroize,
    output logic      [  NUM_CTX-1:0]                zeroize_done
);

  localparam int unsigned NUM_PORTS = 3;
  localparam int unsigned BANK_BITS = $clog2(CTX_BANKS);
  localparam int unsigned ROW_BITS = $clog2(ROWS);

  typedef logic [CTX_BANKS-1:0] bank_set_t;
  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [CTX_BANKS-1:0][WORD_BITS-1:0] slice_t;

  // Banks touched by lanes of a mask starting at a word address
  function automatic bank_set_t bank_set(input bank_t shift, input bank_set_t mask);
    bank_set_t banks;
    for (int unsigned b = 0; b < CTX_BANKS; b++) begin
      banks[b] = mask[bank_t'(b)-shift];
    end
    return banks;
  endfunction

  // Row of bank b for a request at addr, where banks below the start bank take the next row
  function automatic row_t bank_row(input ctx_addr_t addr, input bank_t bank);
    row_t base;
    base = addr[BANK_BITS+:ROW_BITS];
    return (bank < addr[BANK_BITS-1:0]) ? base + row_t'(1) : base;
  endfunction

  // Lane words rotated onto banks
  function automatic slice_t lanes_to_banks(input bank_t shift, input slice_t lanes);
    slice_t banks;
    for (int unsigned b = 0; b < CTX_BANKS; b++) begin
      banks[b] = lanes[bank_t'(b)-shift];
    end
    return banks;
  endfunction

  // Bank words rotated onto lanes
  function automatic slice_t banks_to_lanes(input bank_t shift, input slice_t banks);
    slice_t lanes;
    for (int unsigned k = 0; k < CTX_BANKS; k++) begin
      lanes[k] = banks[bank_t'(k)+shift];
    end
    return lanes;
  endfunction

  // ENGINE PORTS, INDEX 0 HAS PRIORITY
  logic      [NUM_PORTS-1:0] port_rd_req;
  ctx_addr_t                 port_rd_addr[NUM_PORTS];
  bank_set_t                 port_rd_set [NUM_PORTS];
  logic      [NUM_PORTS-1:0] port_rd_gnt;
  logic      [NUM_PORTS-1:0] port_wr_req;
  ctx_addr_t                 port_wr_addr[NUM_PORTS];
  bank_set_t                 port_wr_set [NUM_PORTS];
  slice_t                    port_wr_data[NUM_PORTS];
  logic      [NUM_PORTS-1:0] port_wr_gnt;
  slice_t                    port_rd_data[NUM_PORTS];

  assign port_rd_req[0]   = mul_port.rd_req;
  assign port_rd_req[1]   = as_port.rd_req;
  assign port_rd_req[2]   = sc_port.rd_req;
  assign port_rd_addr[0]  = mul_port.rd_addr;
  assign port_rd_addr[1]  = as_port.rd_addr;
  assign port_rd_addr[2]  = sc_port.rd_addr;
  assign port_rd_set[0]   = bank_set(mul_port.rd_addr[BANK_BITS-1:0], mul_port.rd_mask);
  assign port_rd_set[1]   = bank_set(as_port.rd_addr[BANK_BITS-1:0], as_port.rd_mask);
  assign port_rd_set[2]   = bank_set(sc_port.rd_addr[BANK_BITS-1:0], sc_port.rd_mask);

  assign port_wr_req[0]   = mul_port.wr_req;
  assign port_wr_req[1]   = as_port.wr_req;
  assign port_wr_req[2]   = sc_port.wr_req;
  assign port_wr_addr[0]  = mul_port.wr_addr;
  assign port_wr_addr[1]  = as_port.wr_addr;
  assign port_wr_addr[2]  = sc_port.wr_addr;
  assign port_wr_set[0]   = bank_set(mul_port.wr_addr[BANK_BITS-1:0], mul_port.wr_mask);
  assign port_wr_set[1]   = bank_set(as_port.wr_addr[BANK_BITS-1:0], as_port.wr_mask);
  assign port_wr_set[2]   = bank_set(sc_port.wr_addr[BANK_BITS-1:0], sc_port.wr_mask);
  assign port_wr_data[0]  = mul_port.wr_data;
  assign port_wr_data[1]  = as_port.wr_data;
  assign port_wr_data[2]  = sc_port.wr_data;

  assign mul_port.rd_gnt  = port_rd_gnt[0];
  assign as_port.rd_gnt   = port_rd_gnt[1];
  assign sc_port.rd_gnt   = port_rd_gnt[2];
  assign mul_port.wr_gnt  = port_wr_gnt[0];
  assign as_port.wr_gnt   = port_wr_gnt[1];
  assign sc_port.wr_gnt   = port_wr_gnt[2];
  assign mul_port.rd_data = port_rd_data[0];
  assign as_port.rd_data  = port_rd_data[1];
  assign sc_port.rd_data  = port_rd_data[2];

  // ARBITRATION
  // A request is granted whole or not at all, and only by the bank sets of
  // the requests above it, so grants follow the command streams alone.
  always_comb begin
    bank_set_t rd_taken;
    bank_set_t wr_taken;
    rd_taken = '0;
    wr_taken = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_rd_gnt[p] = port_rd_req[p] && ((port_rd_set[p] & rd_taken) == '0);
      port_wr_gnt[p] = port_wr_req[p] && ((port_wr_set[p] & wr_taken) == '0);
      if (port_rd_gnt[p]) rd_taken = rd_taken | port_rd_set[p];
      if (port_wr_gnt[p]) wr_taken = wr_taken | port_wr_set[p];
    end
  end

  // ENGINE BANK ACCESS
  bank_set_t eng_rd_en;
  row_t      eng_rd_row [CTX_BANKS];
  bank_set_t eng_wr_en;
  row_t      eng_wr_row [CTX_BANKS];
  word_t     eng_wr_word[CTX_BANKS];

  always_comb begin
    slice_t rotated;
    for (int unsigned b = 0; b < CTX_BANKS; b++) begin
      eng_rd_en[b]   = 1'b0;
      eng_rd_row[b]  = '0;
      eng_wr_en[b]   = 1'b0;
      eng_wr_row[b]  = '0;
      eng_wr_word[b] = '0;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rotated = lanes_to_banks(port_wr_addr[p][BANK_BITS-1:0], port_wr_data[p]);
      for (int unsigned b = 0; b < CTX_BANKS; b++) begin
        if (port_rd_gnt[p] && port_rd_set[p][b]) begin
          eng_rd_en[b]  = 1'b1;
          eng_rd_row[b] = bank_row(port_rd_addr[p], bank_t'(b));
        end
        if (port_wr_gnt[p] && port_wr_set[p][b]) begin
          eng_wr_en[b]   = 1'b1;
          eng_wr_row[b]  = bank_row(port_wr_addr[p], bank_t'(b));
          eng_wr_word[b] = rotated[b];
        end
      end
    end
  end

  // STAGING BANK ACCESS
  bank_set_t st_wr_set;
  slice_t    st_wr_banks;

  assign st_wr_set   = bank_set(st_wr_addr[BANK_BITS-1:0], st_wr_mask);
  assign st_wr_banks = lanes_to_banks(st_wr_addr[BANK_BITS-1:0], st_wr_data);

  // ZEROIZE
  logic [NUM_CTX-1:0] zero_busy;
  row_t               zero_row  [NUM_CTX];

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_zero
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        zero_busy[c]    <= 1'b0;
        zero_row[c]     <= '0;
        zeroize_done[c] <= 1'b0;
      end else begin
        zeroize_done[c] <= 1'b0;
        if (zero_busy[c]) begin
          zero_row[c] <= zero_row[c] + row_t'(1);
          if (zero_row[c] == row_t'(ROWS - 1)) begin
            zero_busy[c]    <= 1'b0;
            zeroize_done[c] <= 1'b1;
          end
        end else if (zeroize[c]) begin
          zero_busy[c] <= 1'b1;
          zero_row[c]  <= '0;
        end
      end
    end
  end

  // BANKS
  logic  bank_rd_en  [NUM_CTX][CTX_BANKS];
  row_t  bank_rd_row [NUM_CTX][CTX_BANKS];
  word_t bank_rd_word[NUM_CTX][CTX_BANKS];
  logic  bank_wr_en  [NUM_CTX][CTX_BANKS];
  row_t  bank_wr_row [NUM_CTX][CTX_BANKS];
  word_t bank_wr_word[NUM_CTX][CTX_BANKS];

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    for (genvar b = 0; b < CTX_BANKS; b++) begin : g_bank
      logic engine_owns;
      logic staging_reads;
      logic staging_writes;
      assign engine_owns = (engine_ctx == 1'(c));
      assign staging_reads = st_rd_valid && (st_rd_ctx == 1'(c));
      assign staging_writes = st_wr_valid && (st_wr_ctx == 1'(c));

      // Staging may also unload the engine's context once its program has
      // ended, so a staging access wins over the engine on its context.
      // Zeroize takes the write port from both.
      always_comb begin
        if (staging_reads || !engine_owns) begin
          bank_rd_en[c][b]  = staging_reads;
          bank_rd_row[c][b] = bank_row(st_rd_addr, bank_t'(b));
        end else begin
          bank_rd_en[c][b]  = eng_rd_en[b];
          bank_rd_row[c][b] = eng_rd_row[b];
        end

        if (zero_busy[c]) begin
          bank_wr_en[c][b]   = 1'b1;
          bank_wr_row[c][b]  = zero_row[c];
          bank_wr_word[c][b] = '0;
        end else if (staging_writes || !engine_owns) begin
          bank_wr_en[c][b]   = staging_writes && st_wr_set[b];
          bank_wr_row[c][b]  = bank_row(st_wr_addr, bank_t'(b));
          bank_wr_word[c][b] = st_wr_banks[b];
        end else begin
          bank_wr_en[c][b]   = eng_wr_en[b];
          bank_wr_row[c][b]  = eng_wr_row[b];
          bank_wr_word[c][b] = eng_wr_word[b];
        end
      end

      msl_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(WORD_BITS)
      ) u_ram (
          .clk    (clk),
          .rd_en  (bank_rd_en[c][b]),
          .rd_addr(bank_rd_row[c][b]),
          .rd_data(bank_rd_word[c][b]),
          .wr_en  (bank_wr_en[c][b]),
          .wr_addr(bank_wr_row[c][b]),
          .wr_data(bank_wr_word[c][b])
      );
    end
  end

  // READ ALIGNMENT
  // The bank words arrive one cycle after the grant and are rotated onto
  // lanes and registered, so read data is two cycles after the grant.
  logic  engine_ctx_q;
  bank_t port_shift_q [NUM_PORTS];
  logic  st_rd_ctx_q;
  bank_t st_shift_q;

  always_ff @(posedge clk) begin
    engine_ctx_q <= engine_ctx;
    st_rd_ctx_q  <= st_rd_ctx;
    st_shift_q   <= st_rd_addr[BANK_BITS-1:0];
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_shift_q[p] <= port_rd_addr[p][BANK_BITS-1:0];
    end
  end

  slice_t engine_banks;
  slice_t staging_banks;

  always_comb begin
    for (int unsigned b = 0; b < CTX_BANKS; b++) begin
      engine_banks[b]  = bank_rd_word[engine_ctx_q][b];
      staging_banks[b] = bank_rd_word[st_rd_ctx_q][b];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_rd_data[p] <= banks_to_lanes(port_shift_q[p], engine_banks);
    end
    st_rd_data <= banks_to_lanes(st_shift_q, staging_banks);
  end

endmodule
