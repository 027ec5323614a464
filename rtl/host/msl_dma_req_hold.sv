// Copies of the client requests, so arbitration and ready start from flops
module msl_dma_req_hold
  import msl_pkg::*;
  import msl_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CLIENT REQUESTS
    input logic         [NUM_PORTS-1:0] req_valid,
    input logic         [NUM_PORTS-1:0] req_ready,
    input addr_t                        req_addr [NUM_PORTS],
    input field_bytes_t                 req_bytes[NUM_PORTS],
    input func_t                        req_func [NUM_PORTS],
    input axi_id_t                      req_id   [NUM_PORTS],
    input logic         [NUM_PORTS-1:0] req_raw,

    // HELD REQUESTS
    output logic [NUM_PORTS-1:0] held,  // valid since the last cycle, not yet taken
    output addr_t held_addr[NUM_PORTS],
    output field_bytes_t held_bytes[NUM_PORTS],
    output func_t held_func[NUM_PORTS],
    output axi_id_t held_id[NUM_PORTS],
    output logic [NUM_PORTS-1:0] held_raw
);

  // A request is offered for a handshake from its second cycle on. The source
  // keeps its payload stable until the handshake, so the copies equal the live
  // payload whenever held is set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= req_valid & ~req_ready;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (req_valid[port]) begin
        held_addr[port]  <= req_addr[port];
        held_bytes[port] <= req_bytes[port];
        held_func[port]  <= req_func[port];
        held_id[port]    <= req_id[port];
        held_raw[port]   <= req_raw[port];
      end
    end
  end

endmodule
