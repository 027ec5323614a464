// Client request copies and the round-robin grant of the two ports of one path
module msl_dma_req_arb
  import msl_pkg::*;
  import msl_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CLIENT REQUESTS
    input  logic         [NUM_PORTS-1:0] req_valid,
    output logic         [NUM_PORTS-1:0] req_ready,
    input  addr_t                        req_addr [NUM_PORTS],
    input  field_bytes_t                 req_bytes[NUM_PORTS],
    input  func_t                        req_func [NUM_PORTS],
    input  axi_id_t                      req_id   [NUM_PORTS],
    input  logic         [NUM_PORTS-1:0] req_raw,

    // HELD REQUESTS
    output logic [NUM_PORTS-1:0] held,  // valid since the last cycle, not yet taken
    output addr_t held_addr[NUM_PORTS],
    output field_bytes_t held_bytes[NUM_PORTS],
    output func_t held_func[NUM_PORTS],
    output axi_id_t held_id[NUM_PORTS],
    output logic [NUM_PORTS-1:0] held_raw,

    // GRANT
    input  logic [NUM_PORTS-1:0] eligible,    // held and takeable now
    input  logic                 path_ready,
    output logic                 accept,
    output logic                 accept_port
);

  logic [NUM_PORTS-1:0] grant;
  logic                 last_grant;

  // COPIES
  // A request is offered for a handshake from its second cycle on. The source
  // keeps its payload stable until the handshake, so the copies equal the live
  // payload whenever held is set, and ready depends on flops only.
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

  // ROUND ROBIN
  always_comb begin
    grant = '0;
    if (eligible[PORT_QM] && (!eligible[PORT_DISPATCH] || (last_grant == PORT_DISPATCH))) begin
      grant[PORT_QM] = 1'b1;
    end else if (eligible[PORT_DISPATCH]) begin
      grant[PORT_DISPATCH] = 1'b1;
    end
  end

  assign req_ready   = path_ready ? grant : '0;
  assign accept      = (req_valid & req_ready) != '0;
  assign accept_port = grant[PORT_DISPATCH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant <= PORT_DISPATCH;
    end else if (accept) begin
      last_grant <= accept_port;
    end
  end

endmodule
