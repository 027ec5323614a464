// Burst record queue of msl_dma_wr
module msl_dma_wr_chk
  import msl_pkg::*;
  import msl_dma_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic  [               NUM_PORTS-1:0] req_valid,
    input logic                                 aw_load,
    input logic                                 record_in_ready,
    input logic  [$clog2(AXI_MAX_WRITES+1)-1:0] record_count,
    input logic  [$clog2(AXI_MAX_WRITES+1)-1:0] outstanding,
    input logic  [               NUM_PORTS-1:0] req_ready,
    input func_t                                req_func       [NUM_PORTS],
    input logic  [               NUM_FUNCS-1:0] kill_funcs
);

  // A record leaves before its beats go out, so before its B can arrive
  records_within_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) record_count <= outstanding);

  // Every accepted completion write gets its response
  completion_write_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[PORT_QM] && req_ready[PORT_QM] |-> !func_hit(
      kill_funcs, req_func[PORT_QM]
  ));

  records_fit :
  assert property (@(posedge clk) disable iff (!rst_n) aw_load |-> record_in_ready);

endmodule

bind msl_dma_wr msl_dma_wr_chk u_msl_dma_wr_chk (.*);
