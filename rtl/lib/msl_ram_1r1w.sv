// One-read one-write RAM with a registered read port
module msl_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data
);

`ifdef MSL_ASAP7_MACROS
  localparam bit UseMacro = 1'b1;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    // TILES OF fakeregfile_128x64
    localparam int unsigned ADDR_BITS = $clog2(DEPTH);
    localparam int unsigned TILE_ROWS = 128;
    localparam int unsigned TILE_BITS = 64;
    localparam int unsigned TILE_ADDR_BITS = 7;
    localparam int unsigned COLUMNS = (WIDTH + TILE_BITS - 1) / TILE_BITS;
    localparam int unsigned BANKS = (DEPTH + TILE_ROWS - 1) / TILE_ROWS;
    localparam int unsigned BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned PADDED_BITS = COLUMNS * TILE_BITS;

    logic [TILE_ADDR_BITS-1:0] tile_rd_addr;
    logic [TILE_ADDR_BITS-1:0] tile_wr_addr;
    logic [     BANK_BITS-1:0] rd_bank;
    logic [     BANK_BITS-1:0] wr_bank;
    logic [     BANK_BITS-1:0] rd_bank_q;
    logic [   PADDED_BITS-1:0] padded_wr_data;
    logic [   PADDED_BITS-1:0] bank_rd_data   [BANKS];

    // narrow arrays use the low rows of one bank
    if (ADDR_BITS > TILE_ADDR_BITS) begin : g_split
      assign tile_rd_addr = rd_addr[TILE_ADDR_BITS-1:0];
      assign tile_wr_addr = wr_addr[TILE_ADDR_BITS-1:0];
      assign rd_bank = BANK_BITS'(rd_addr[ADDR_BITS-1:TILE_ADDR_BITS]);
      assign wr_bank = BANK_BITS'(wr_addr[ADDR_BITS-1:TILE_ADDR_BITS]);
    end else begin : g_single
      assign tile_rd_addr = TILE_ADDR_BITS'(rd_addr);
      assign tile_wr_addr = TILE_ADDR_BITS'(wr_addr);
      assign rd_bank = '0;
      assign wr_bank = '0;
    end

    assign padded_wr_data = PADDED_BITS'(wr_data);

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en && (rd_bank == BANK_BITS'(bank))),
            .raddr_in (tile_rd_addr),
            .rdata_out(bank_rd_data[bank][column*TILE_BITS+:TILE_BITS]),
            .wclk     (clk),
            .wen_in   (wr_en && (wr_bank == BANK_BITS'(bank))),
            .waddr_in (tile_wr_addr),
            .wdata_in (padded_wr_data[column*TILE_BITS+:TILE_BITS]),
            .wmask_in ({TILE_BITS{1'b1}})
        );
      end
    end

    // the bank of the last read picks the output, as the macros hold theirs
    always_ff @(posedge clk) begin
      if (rd_en) rd_bank_q <= rd_bank;
    end

    assign rd_data = bank_rd_data[rd_bank_q][WIDTH-1:0];
  end else begin : g_model
    // Flop array model. A read of the address written in the same cycle
    // returns the old word, which is what the macro does.
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) storage[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= storage[rd_addr];
    end
  end

endmodule
