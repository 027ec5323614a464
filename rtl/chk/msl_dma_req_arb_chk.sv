// Client request rules of one path of msl_dma
module msl_dma_req_arb_chk
  import msl_pkg::*;
  import msl_dma_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic         [NUM_PORTS-1:0] req_valid,
    input logic         [NUM_PORTS-1:0] req_ready,
    input addr_t                        req_addr [NUM_PORTS],
    input field_bytes_t                 req_bytes[NUM_PORTS],
    input func_t                        req_func [NUM_PORTS],
    input axi_id_t                      req_id   [NUM_PORTS],
    input logic         [NUM_PORTS-1:0] req_raw
);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    // Raw transfers are word aligned, so their last word never needs a beat past the request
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

endmodule

bind msl_dma_req_arb msl_dma_req_arb_chk u_msl_dma_req_arb_chk (.*);
