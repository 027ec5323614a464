// Register scoreboard of the sequencer: pending writes and read locks per command tag
module msl_seq_sb
  import msl_pkg::*;
  import msl_ucode_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 16,
    parameter int unsigned TAG_INDEX_BITS = $clog2(NUM_TAGS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,  // drop every entry, units were aborted

    // ISSUE
    input logic issue,
    input logic [TAG_INDEX_BITS-1:0] issue_tag,
    input logic [SB_SLOTS-1:0] issue_rd,  // released by rel
    input logic [SB_SLOTS-1:0] issue_hold,  // read until the write-back
    input logic [SB_SLOTS-1:0] issue_wr,
    input logic issue_rel,  // events the command will report
    input logic issue_wb,
    input logic issue_flag,
    input logic issue_fwd,  // a product whose result the multiplier forwards
    input logic issue_as_fwd,  // an add/subtract result the unit's bypass serves
    input ctx_addr_t issue_dst,

    // FORWARDING QUERY
    // A product may read the destination of a product still in flight when the
    // multiplier forwards it, and an add/subtract command that of an earlier
    // add/subtract command. Both need the exact same address.
    input  logic                     query_mul,
    input  logic                     query_as,
    input  ctx_addr_t                query_a,
    input  ctx_addr_t                query_b,
    input  logic      [SB_SLOTS-1:0] query_a_mask,
    input  logic      [SB_SLOTS-1:0] query_b_mask,
    output logic                     query_raw,     // a source of A or B waits for a write
    output logic                     query_fwd_a,   // A comes from a product in flight
    output logic                     query_fwd_b,

    // UNIT EVENTS
    input logic [               2:0] rel_valid,
    input tag_t [               2:0] rel_tag,
    input logic [               2:0] wb_valid,
    input tag_t [               2:0] wb_tag,
    input logic                      flag_valid,
    input logic [TAG_INDEX_BITS-1:0] flag_tag,    // one compare in flight at a time

    // STATE
    output logic [SB_SLOTS-1:0] pending_wr,
    output logic [SB_SLOTS-1:0] locked,
    output logic [SB_SLOTS-1:0] rd_locked,     // released by rel only, for the write checker
    output logic [NUM_TAGS-1:0] tag_busy,
    output logic                flag_pending,
    output logic                all_idle
);

  logic      [NUM_TAGS-1:0][SB_SLOTS-1:0] rd_mask;
  logic      [NUM_TAGS-1:0][SB_SLOTS-1:0] hold_mask;
  logic      [NUM_TAGS-1:0][SB_SLOTS-1:0] wr_mask;
  logic      [NUM_TAGS-1:0]               wait_rel;
  logic      [NUM_TAGS-1:0]               wait_wb;
  logic      [NUM_TAGS-1:0]               wait_flag;
  logic      [NUM_TAGS-1:0]               fwd_ok;
  logic      [NUM_TAGS-1:0]               as_fwd_ok;
  ctx_addr_t                              fwd_dst   [NUM_TAGS];
  logic      [NUM_TAGS-1:0]               rel_hit;
  logic      [NUM_TAGS-1:0]               wb_hit;
  logic      [NUM_TAGS-1:0]               flag_hit;

  // EVENT DECODE
  always_comb begin
    rel_hit  = '0;
    wb_hit   = '0;
    flag_hit = '0;
    for (int unsigned unit = 0; unit < 3; unit++) begin
      if (rel_valid[unit]) rel_hit[rel_tag[unit][TAG_INDEX_BITS-1:0]] = 1'b1;
      if (wb_valid[unit]) wb_hit[wb_tag[unit][TAG_INDEX_BITS-1:0]] = 1'b1;
    end
    if (flag_valid) flag_hit[flag_tag] = 1'b1;
  end

  // PER TAG STATE
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_mask   <= '0;
      hold_mask <= '0;
      wr_mask   <= '0;
      wait_rel  <= '0;
      wait_wb   <= '0;
      wait_flag <= '0;
      fwd_ok    <= '0;
      as_fwd_ok <= '0;
      fwd_dst   <= '{default: '0};
    end else begin
      for (int unsigned tag = 0; tag < NUM_TAGS; tag++) begin
        if (issue && issue_tag == TAG_INDEX_BITS'(tag)) begin
          rd_mask[tag]   <= issue_rd;
          hold_mask[tag] <= issue_hold;
          wr_mask[tag]   <= issue_wr;
          wait_rel[tag]  <= issue_rel;
          wait_wb[tag]   <= issue_wb;
          wait_flag[tag] <= issue_flag;
          fwd_ok[tag]    <= issue_fwd;
          as_fwd_ok[tag] <= issue_as_fwd;
          fwd_dst[tag]   <= issue_dst;
        end else begin
          if (rel_hit[tag]) begin
            rd_mask[tag]  <= '0;
            wait_rel[tag] <= 1'b0;
          end
          if (wb_hit[tag]) begin
            hold_mask[tag] <= '0;
            wr_mask[tag]   <= '0;
            wait_wb[tag]   <= 1'b0;
          end
          // A compare has no write-back, so its held sources go with the flag
          if (flag_hit[tag]) begin
            hold_mask[tag] <= '0;
            wait_flag[tag] <= 1'b0;
          end
        end
      end
    end
  end

  // SUMMARY
  always_comb begin
    pending_wr = '0;
    rd_locked  = '0;
    locked     = '0;
    for (int unsigned tag = 0; tag < NUM_TAGS; tag++) begin
      pending_wr = pending_wr | wr_mask[tag];
      rd_locked  = rd_locked | rd_mask[tag];
      locked     = locked | rd_mask[tag] | hold_mask[tag];
    end
  end

  always_comb begin
    query_raw   = 1'b0;
    query_fwd_a = 1'b0;
    query_fwd_b = 1'b0;
    for (int unsigned tag = 0; tag < NUM_TAGS; tag++) begin
      if ((wr_mask[tag] & query_a_mask) != '0) begin
        if (((query_mul && fwd_ok[tag]) || (query_as && as_fwd_ok[tag])) && fwd_dst[tag] == query_a)
          query_fwd_a = 1'b1;
        else query_raw = 1'b1;
      end
      if ((wr_mask[tag] & query_b_mask) != '0) begin
        if (((query_mul && fwd_ok[tag]) || (query_as && as_fwd_ok[tag])) && fwd_dst[tag] == query_b)
          query_fwd_b = 1'b1;
        else query_raw = 1'b1;
      end
    end
  end

  assign tag_busy     = wait_rel | wait_wb | wait_flag;
  assign flag_pending = |wait_flag;
  assign all_idle     = ~|tag_busy;

endmodule
