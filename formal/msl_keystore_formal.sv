// Key store against a free dispatcher, register block and reset bus
module msl_keystore_formal
  import msl_pkg::*;
#(
    parameter bit LOADED_KEY = 1'b0  // the zeroization cover needs a valid key
) (
    input logic clk,

    // REGISTER BLOCK
    input logic  tamper,
    input logic  cmd_valid,
    input logic  cmd_all,
    input slot_t cmd_slot,

    // RESET BUS
    input logic                 reset_valid,
    input logic [NUM_FUNCS-1:0] reset_funcs,
    input logic [NUM_FUNCS-1:0] reset_flrs,
    input logic                 reset_all,

    // DISPATCHER
    input logic                      rsv_valid,
    input slot_t                     rsv_slot,
    input key_type_t                 rsv_type,
    input logic      [NUM_FUNCS-1:0] rsv_owner,
    input logic                      cp_valid,
    input slot_t                     cp_slot,
    input func_t                     cp_func,
    input key_type_t                 cp_type,
    input logic      [         15:0] cp_gen,
    input logic      [          5:0] cp_rows,
    input logic                      ld_valid,
    input slot_t                     ld_slot,
    input logic      [          8:0] ld_word,
    input logic      [          1:0] ld_data,    // the bits kept by the RAM stand-in
    input logic                      ld_commit,
    input logic                      ld_cancel,

    // WATCHED ROW
    input slot_t       watch_slot,
    input logic  [5:0] watch_row
);

  localparam int unsigned SLOT_ROWS = SLOT_WORDS / 8;
  localparam int unsigned GROUP_ROWS = SLOT_ROWS / 4;
  localparam int unsigned ZEROIZE_BOUND = NUM_SLOTS * (GROUP_ROWS + 1);

  logic rst_n = 1'b0;
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    rst_n      <= 1'b1;
    past_valid <= 1'b1;
  end

  msl_key_if key ();
  msl_fnrst_if fnrst ();

  logic key_busy;
  logic scrub_done;

  msl_keystore u_keystore (
      .clk          (clk),
      .rst_n        (rst_n),
      .tamper       (tamper),
      .key          (key),
      .fnrst        (fnrst),
      .key_cmd_valid(cmd_valid),
      .key_cmd_all  (cmd_all),
      .key_cmd_slot (cmd_slot),
      .key_busy     (key_busy),
      .scrub_done   (scrub_done)
  );

  assign key.rsv_valid = rsv_valid;
  assign key.rsv_slot  = rsv_slot;
  assign key.rsv_type  = rsv_type;
  assign key.rsv_owner = rsv_owner;
  assign key.cp_valid  = cp_valid;
  assign key.cp_slot   = cp_slot;
  assign key.cp_func   = cp_func;
  assign key.cp_type   = cp_type;
  assign key.cp_gen    = cp_gen;
  assign key.cp_rows   = cp_rows;
  assign key.ld_valid  = ld_valid;
  assign key.ld_slot   = ld_slot;
  assign key.ld_word   = ld_word;
  assign key.ld_data   = 64'(ld_data);
  assign key.ld_commit = ld_commit;
  assign key.ld_cancel = ld_cancel;

  // WATCHED ROW
  // One row of one slot is followed, chosen freely and held
  slot_t       watch_slot_prev;
  logic  [5:0] watch_row_prev;

  always_ff @(posedge clk) begin
    watch_slot_prev <= watch_slot;
    watch_row_prev  <= watch_row;
  end

  always_comb begin
    assume (watch_row < 6'(SLOT_ROWS));
    if (past_valid) assume (watch_slot == watch_slot_prev && watch_row == watch_row_prev);
  end

  // RESET BUS

  msl_fnrst_formal u_reset_bus (
      .clk        (clk),
      .rst_n      (rst_n),
      .reset_valid(reset_valid),
      .reset_funcs(reset_funcs),
      .reset_flrs (reset_flrs),
      .reset_all  (reset_all),
      .reset_start(),
      .fnrst      (fnrst)
  );

  // LOAD PROTOCOL
  // Words go only to a slot that this port reserved and has not closed, one
  // load at a time. The words of one row arrive together, so the watched row
  // is not written again in a load once another row has followed it.
  logic                  rsv_take;
  logic                  ld_beat;
  logic                  ld_word_beat;
  logic                  ld_close;
  logic  [NUM_SLOTS-1:0] load_open;
  logic                  load_active;
  slot_t                 load_slot;
  logic                  watch_hit;
  logic                  watch_written;
  logic                  watch_left;

  assign rsv_take = key.rsv_ready && key.rsv_ok;
  assign ld_beat = ld_valid && key.ld_ready;
  assign ld_word_beat = ld_beat && !ld_cancel;
  assign ld_close = ld_beat && (ld_cancel || ld_commit);
  assign watch_hit = (ld_slot == watch_slot) && (ld_word[8:3] == watch_row);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_open     <= '0;
      load_active   <= 1'b0;
      load_slot     <= '0;
      watch_written <= 1'b0;
      watch_left    <= 1'b0;
    end else begin
      if (ld_close) load_open[ld_slot] <= 1'b0;
      if (rsv_take) load_open[rsv_slot] <= 1'b1;
      if (ld_close) load_active <= 1'b0;
      else if (ld_beat) load_active <= 1'b1;
      if (ld_beat) load_slot <= ld_slot;
      if (rsv_take && rsv_slot == watch_slot) begin
        watch_written <= 1'b0;
        watch_left    <= 1'b0;
      end else if (ld_word_beat && watch_hit) begin
        watch_written <= 1'b1;
      end else if (ld_word_beat && watch_written) begin
        watch_left <= 1'b1;
      end
    end
  end

  always_comb begin
    if (ld_valid) begin
      assume (load_open[ld_slot]);
      assume (ld_word < 9'(SLOT_WORDS));
      assume (!(ld_commit && ld_cancel));
      if (load_active) assume (ld_slot == load_slot);
      if (watch_hit && !ld_cancel) assume (!watch_left);
    end
  end

  // Expected contents of the watched row: zeros from the reservation on, then the words loaded
  logic [7:0][63:0] watch_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_data <= '0;
    end else if (rsv_take && rsv_slot == watch_slot) begin
      watch_data <= '0;
    end else if (ld_word_beat && watch_hit) begin
      watch_data[ld_word[2:0]] <= key.ld_data;
    end
  end

  // COPY TRACKING
  // A copy is spoiled when the slot, its owner, type or generation changes
  // while rows are still read from the RAM
  logic             copy_open;
  slot_t            copy_slot;
  func_t            copy_func;
  key_type_t        copy_type;
  logic      [15:0] copy_gen;
  logic             copy_spoiled;
  logic             copy_reading;
  logic             copy_granted;
  logic             slot_matches;

  assign copy_granted = key.cp_ready && !key.cp_revoked;
  assign copy_reading = (u_keystore.cp_state != '0);
  assign slot_matches = key.slot_valid[copy_slot] && key.slot_owner[copy_slot][copy_func] &&
      (key.slot_type[copy_slot] == copy_type) && (key.slot_gen[copy_slot] == copy_gen);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_open    <= 1'b0;
      copy_spoiled <= 1'b0;
    end else if (copy_granted) begin
      copy_open    <= 1'b1;
      copy_slot    <= cp_slot;
      copy_func    <= cp_func;
      copy_type    <= cp_type;
      copy_gen     <= cp_gen;
      copy_spoiled <= 1'b0;
    end else begin
      if (key.row_valid && key.row_last) copy_open <= 1'b0;
      if (copy_reading && !slot_matches) copy_spoiled <= 1'b1;
    end
  end

  // ZEROIZATION AGE
  // Counted from the latest request, because a request that meets the sweep
  // of its own slot restarts that sweep
  logic [5:0] mark_age[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] key_zeroized;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_age
    always_ff @(posedge clk) begin
      if (!rst_n || !u_keystore.zero_mark[s] || u_keystore.zero_now[s]) mark_age[s] <= '0;
      else if (mark_age[s] != '1) mark_age[s] <= mark_age[s] + 6'd1;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) key_zeroized[s] <= 1'b0;
      else if (u_keystore.zero_now[s] && key.slot_valid[s]) key_zeroized[s] <= 1'b1;
      else if (!u_keystore.zero_mark[s]) key_zeroized[s] <= 1'b0;
    end

    always_comb begin
      if (rst_n) zeroize_within_bound : assert (mark_age[s] < 6'(ZEROIZE_BOUND));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      if (copy_granted) begin
        copy_grant_checked :
        assert (key.slot_valid[cp_slot] && key.slot_owner[cp_slot][cp_func] &&
                key.slot_type[cp_slot] == cp_type && key.slot_gen[cp_slot] == cp_gen);
      end
      if (key.row_valid) row_of_granted_copy : assert (copy_open && !copy_granted);
      if (!key.row_valid) row_data_quiet : assert (key.row_data == '0);
      if (key.row_valid && key.row_last && copy_spoiled)
        spoiled_copy_revoked : assert (key.cp_revoked);
      if (key.row_valid && !copy_spoiled && copy_slot == watch_slot && key.row_index == watch_row) begin
        row_data_of_slot : assert (key.row_data == watch_data);
      end
    end
  end

  // REACH
  // A clean copy of loaded words, and the end of a zeroization
  logic [NUM_SLOTS-1:0] mark_prev;
  logic [NUM_SLOTS-1:0] zeroize_end;

  always_ff @(posedge clk) mark_prev <= rst_n ? u_keystore.zero_mark : '0;

  assign zeroize_end = (LOADED_KEY ? key_zeroized : mark_prev) & ~u_keystore.zero_mark;

  always_comb begin
    if (rst_n) begin
      key_copy_reached :
      cover (key.row_valid && key.row_last && !key.cp_revoked && copy_slot == watch_slot &&
             key.row_index == watch_row && watch_data != '0);
      zeroize_end_reached : cover (zeroize_end != '0);
    end
  end

endmodule

// Stand-in for the key store RAM that keeps the low bits of each 64-bit word
module msl_ram_1p #(
    parameter int unsigned DEPTH = 384,
    parameter int unsigned WIDTH = 512
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // The harness loads words whose other bits are zero, so every read after
  // the reset sweep returns what the full RAM would
  localparam int unsigned KEEP_BITS = 2;
  localparam int unsigned WORDS = WIDTH / 64;

  logic [WORDS*KEEP_BITS-1:0] storage  [DEPTH];
  logic [WORDS*KEEP_BITS-1:0] kept_in;
  logic [WORDS*KEEP_BITS-1:0] kept_out;

  for (genvar w = 0; w < WORDS; w++) begin : g_word
    assign kept_in[w*KEEP_BITS+:KEEP_BITS] = wdata[w*64+:KEEP_BITS];
    assign rdata[w*64+:64] = 64'(kept_out[w*KEEP_BITS+:KEEP_BITS]);
  end

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) storage[addr] <= kept_in;
      else kept_out <= storage[addr];
    end
  end

  logic unused_wdata;
  assign unused_wdata = ^wdata;

endmodule
