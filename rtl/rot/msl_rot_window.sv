// Operand window of 4 KiB in four RAM banks, shared by the unloader, the stager and the bus
module msl_rot_window
  import msl_rot_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          msl_rot_word_if.server unload,
          msl_rot_word_if.server stage,
          msl_rot_word_if.server bus
);

  localparam int unsigned NUM_CLIENTS = 3;
  localparam int unsigned BANK_BITS = $clog2(WINDOW_BANKS);
  localparam int unsigned ROW_BITS = $clog2(WINDOW_BANK_WORDS);

  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [BANK_BITS-1:0] bank_t;

  // ARBITRATION
  // The unloader goes first, then the stager, then the bus. Only one job runs
  // at a time, so the first two never wait long and the bus waits at most a
  // few cycles.
  logic         [NUM_CLIENTS-1:0] want;
  logic         [NUM_CLIENTS-1:0] grant;
  logic                           take_write;
  window_word_t                   take_addr;
  logic         [           63:0] take_data;

  assign want = {bus.req_valid, stage.req_valid, unload.req_valid};

  always_comb begin
    grant = '0;
    if (want[0]) grant[0] = 1'b1;
    else if (want[1]) grant[1] = 1'b1;
    else if (want[2]) grant[2] = 1'b1;
  end

  assign unload.req_ready = grant[0];
  assign stage.req_ready  = grant[1];
  assign bus.req_ready    = grant[2];

  always_comb begin
    take_write = bus.req_write;
    take_addr  = bus.req_addr;
    take_data  = bus.req_data;
    if (grant[0]) begin
      take_write = unload.req_write;
      take_addr  = unload.req_addr;
      take_data  = unload.req_data;
    end else if (grant[1]) begin
      take_write = stage.req_write;
      take_addr  = stage.req_addr;
      take_data  = stage.req_data;
    end
  end

  // BANKS
  logic  [WINDOW_BANKS-1:0]       bank_rd;
  logic  [WINDOW_BANKS-1:0]       bank_wr;
  logic  [WINDOW_BANKS-1:0][63:0] bank_data;
  bank_t                          take_bank;
  row_t                           take_row;

  assign take_bank = take_addr[WINDOW_WORD_BITS-1-:BANK_BITS];
  assign take_row  = take_addr[ROW_BITS-1:0];

  for (genvar b = 0; b < WINDOW_BANKS; b++) begin : g_bank
    assign bank_rd[b] = (|grant) && !take_write && (take_bank == bank_t'(b));
    assign bank_wr[b] = (|grant) && take_write && (take_bank == bank_t'(b));

    msl_ram_1r1w #(
        .DEPTH(WINDOW_BANK_WORDS),
        .WIDTH(64)
    ) u_bank (
        .clk    (clk),
        .rd_en  (bank_rd[b]),
        .rd_addr(take_row),
        .rd_data(bank_data[b]),
        .wr_en  (bank_wr[b]),
        .wr_addr(take_row),
        .wr_data(take_data)
    );
  end

  // READ RESPONSES
  logic  [NUM_CLIENTS-1:0] rsp_to;
  bank_t                   rsp_bank;
  logic  [           63:0] rsp_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_to   <= '0;
      rsp_bank <= '0;
    end else begin
      rsp_to   <= take_write ? '0 : grant;
      rsp_bank <= take_bank;
    end
  end

  assign rsp_word         = bank_data[rsp_bank];

  assign unload.rsp_valid = rsp_to[0];
  assign unload.rsp_data  = rsp_word;
  assign unload.rsp_err   = 1'b0;
  assign stage.rsp_valid  = rsp_to[1];
  assign stage.rsp_data   = rsp_word;
  assign stage.rsp_err    = 1'b0;
  assign bus.rsp_valid    = rsp_to[2];
  assign bus.rsp_data     = rsp_word;
  assign bus.rsp_err      = 1'b0;

endmodule
