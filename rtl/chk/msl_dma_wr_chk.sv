// Burst record queue of msl_dma_wr
module msl_dma_wr_chk
  import msl_pkg::*;
  import msl_dma_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic         [               NUM_PORTS-1:0] req_valid,
    input addr_t                                       req_addr       [NUM_PORTS],
    input field_bytes_t                                req_bytes      [NUM_PORTS],
    input logic         [               NUM_PORTS-1:0] req_raw,
    input logic                                        aw_load,
    input logic                                        record_in_ready,
    input logic         [$clog2(AXI_MAX_WRITES+1)-1:0] record_count,
    input logic         [$clog2(AXI_MAX_WRITES+1)-1:0] outstanding,
    input logic         [               NUM_PORTS-1:0] req_ready,
    input func_t                                       req_func       [NUM_PORTS],
    input axi_id_t                                     req_id         [NUM_PORTS],
    input logic         [               NUM_FUNCS-1:0] kill_funcs
);

  // A record leaves before its beats go out, so before its B can arrive
  records_within_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) record_count <= outstanding);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    raw_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] && req_raw[port] |-> req_addr[port][2:0] == 3'd0);

    length_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] |-> req_bytes[port] != '0 && req_bytes[port] <= field_bytes_t'(MAX_FIELD_BYTES));

    // The request is taken from copies made in the cycle before the handshake
    logic         open_before;
    addr_t        addr_before;
    field_bytes_t bytes_before;
    func_t        func_before;
    axi_id_t      id_before;
    logic         raw_before;

    always_ff @(posedge clk) begin
      open_before  <= req_valid[port] && !req_ready[port];
      addr_before  <= req_addr[port];
      bytes_before <= req_bytes[port];
      func_before  <= req_func[port];
      id_before    <= req_id[port];
      raw_before   <= req_raw[port];
    end

    request_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        open_before && req_valid[port] |-> req_addr[port] == addr_before &&
        req_bytes[port] == bytes_before && req_func[port] == func_before &&
        req_id[port] == id_before && req_raw[port] == raw_before);
  end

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
