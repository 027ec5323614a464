// Function reset sequencer, serving waiting requests together as one set
module msl_regs_fnrst
  import msl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ENDPOINT
    input  logic [NUM_FUNCS-1:0] flr_req,
    output logic [NUM_FUNCS-1:0] flr_done,
    input  logic [NUM_FUNCS-1:0] func_enable,

    // RESET BUS
    msl_fnrst_if.source fnrst_qm,
    msl_fnrst_if.source fnrst_dma,
    msl_fnrst_if.source fnrst_dispatch,
    msl_fnrst_if.source fnrst_key,

    // REGISTER BLOCK
    output logic start_set,  // first cycle of a set, queue blocks of set_flr clear
    output logic set_all,
    output logic [NUM_FUNCS-1:0] set_flr,
    output logic [NUM_FUNCS-1:0] page_blocked,  // page reads zero and ignores writes
    output logic [NUM_FUNCS-1:0] fetch_enable,  // function enabled and no reset waiting or running
    output logic [NUM_FUNCS-1:0] flr_waiting  // FLR of the function or of the PF sampled, set not yet served
);

  localparam int unsigned NUM_UNITS = 4;

  logic [NUM_FUNCS-1:0] enable_prev;
  logic [NUM_FUNCS-1:0] pending;
  logic [NUM_FUNCS-1:0] pending_flr;
  logic [NUM_FUNCS-1:0] waiting;
  logic [NUM_FUNCS-1:0] waiting_flr;
  logic                 serving;
  logic [NUM_FUNCS-1:0] set_funcs;
  logic [NUM_FUNCS-1:0] set_done;  // FLR functions of the set, each gets flr_done
  logic [NUM_UNITS-1:0] acked;
  logic [NUM_UNITS-1:0] ack_now;
  logic                 all_acked;
  logic                 start;
  logic [NUM_FUNCS-1:0] serving_funcs;
  logic [NUM_FUNCS-1:0] serving_flr;

  // WAITING REQUESTS
  // Requests of this cycle join a set that starts now, so a request
  // sampled while the bus is idle is in service in the next cycle.
  assign waiting     = pending | flr_req | (enable_prev & ~func_enable);
  assign waiting_flr = pending_flr | flr_req;
  assign start       = !serving && (waiting != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_prev <= '0;
      pending     <= '0;
      pending_flr <= '0;
    end else begin
      enable_prev <= func_enable;
      pending     <= start ? '0 : waiting;
      pending_flr <= start ? '0 : waiting_flr;
    end
  end

  // SET IN SERVICE
  assign ack_now   = {fnrst_key.ack, fnrst_dispatch.ack, fnrst_dma.ack, fnrst_qm.ack};
  assign all_acked = &(acked | ack_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serving   <= 1'b0;
      set_funcs <= '0;
      set_flr   <= '0;
      set_all   <= 1'b0;
      set_done  <= '0;
      acked     <= '0;
      start_set <= 1'b0;
    end else begin
      start_set <= 1'b0;
      if (start) begin
        serving   <= 1'b1;
        set_funcs <= waiting_flr[0] ? '1 : waiting;
        set_flr   <= waiting_flr[0] ? '1 : waiting_flr;
        set_all   <= waiting_flr[0];
        set_done  <= waiting_flr;
        acked     <= '0;
        start_set <= 1'b1;
      end else if (serving) begin
        acked <= acked | ack_now;
        if (all_acked) serving <= 1'b0;
      end
    end
  end

  // flr_done comes in the cycle of the last ack rather than a cycle later, so
  // a request that waits behind a set of 1,000 cycles and then takes a set of
  // 1,000 cycles itself is done 2,000 cycles after it was sampled.
  assign flr_done             = (rst_n && serving && all_acked) ? set_done : '0;

  assign fnrst_qm.valid       = serving;
  assign fnrst_qm.funcs       = set_funcs;
  assign fnrst_qm.flr         = set_flr;
  assign fnrst_qm.all         = set_all;
  assign fnrst_dma.valid      = serving;
  assign fnrst_dma.funcs      = set_funcs;
  assign fnrst_dma.flr        = set_flr;
  assign fnrst_dma.all        = set_all;
  assign fnrst_dispatch.valid = serving;
  assign fnrst_dispatch.funcs = set_funcs;
  assign fnrst_dispatch.flr   = set_flr;
  assign fnrst_dispatch.all   = set_all;
  assign fnrst_key.valid      = serving;
  assign fnrst_key.funcs      = set_funcs;
  assign fnrst_key.flr        = set_flr;
  assign fnrst_key.all        = set_all;

  // BLOCKED PAGES AND FETCH ENABLES
  assign serving_funcs        = serving ? set_funcs : '0;
  assign serving_flr          = serving ? set_flr : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_blocked <= '0;
      fetch_enable <= '0;
      flr_waiting  <= '0;
    end else begin
      page_blocked <= waiting_flr | {NUM_FUNCS{waiting_flr[0]}} | serving_flr;
      fetch_enable <= func_enable & ~waiting & ~{NUM_FUNCS{waiting_flr[0]}} & ~serving_funcs;
      flr_waiting  <= start ? '0 : waiting_flr | {NUM_FUNCS{waiting_flr[0]}};
    end
  end

endmodule
