// Data port rules of msl_rot_stage_rd
module msl_rot_stage_rd_chk
  import msl_pkg::*;
  import msl_rot_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                data_valid,
    input logic                data_ready,
    input logic         [63:0] data,
    input logic                data_last,
    input logic                data_err,
    input logic                req_ready,
    input logic                pending,
    input logic                window_req,
    input logic                window_ready,
    input window_word_t        window_addr,
    input logic                fuse_req,
    input logic                fuse_ready,
    input fuse_addr_t          fuse_addr,
    input logic                fuse_open,
    input logic                void_valid
);

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req_ready);

  data_held :
  assert property (@(posedge clk) disable iff (!rst_n || void_valid)
      data_valid && !data_ready |=> data_valid && $stable(
      {data, data_last, data_err}
  ));

  one_source_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(window_req && fuse_req));

  no_read_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> !window_req && !fuse_req);

  // A void does not withdraw a read on either source
  window_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_req && !window_ready |=> window_req && $stable(
      window_addr
  ));

  fuse_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fuse_req && !fuse_ready |=> fuse_req && $stable(
      fuse_addr
  ));

  fuse_only_while_loading :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_req |-> fuse_open);

endmodule

bind msl_rot_stage_rd msl_rot_stage_rd_chk u_msl_rot_stage_rd_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .data_valid  (rd.data_valid),
    .data_ready  (rd.data_ready),
    .data        (rd.data),
    .data_last   (rd.data_last),
    .data_err    (rd.data_err),
    .req_ready   (rd.req_ready),
    .pending     (pending),
    .window_req  (window.req_valid),
    .window_ready(window.req_ready),
    .window_addr (window.req_addr),
    .fuse_req    (fuse.req_valid),
    .fuse_ready  (fuse.req_ready),
    .fuse_addr   (fuse.req_addr),
    .fuse_open   (fuse_open),
    .void_valid  (rd.void_valid)
);
