// Queue configuration from msl_regs and queue state from msl_qm
interface msl_qcfg_if;
  import msl_pkg::*;

  // CONFIGURATION, FROM msl_regs
  addr_t sq_base[NUM_QUEUES];
  addr_t cq_base[NUM_QUEUES];
  logic [3:0] log2_size[NUM_QUEUES];
  func_t bind_func[NUM_QUEUES];
  logic [7:0] weight[NUM_QUEUES];
  logic [4:0] queue_cap[NUM_QUEUES];
  ring_idx_t sq_tail[NUM_QUEUES];
  ring_idx_t cq_head[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] enable;
  logic [NUM_QUEUES-1:0] irq_enable;
  logic [NUM_QUEUES-1:0] ring_reset;  // pulse: ring state to zero, phase to one, error cleared
  logic [NUM_QUEUES-1:0] tail_error;  // pulse: doorbell at or beyond the ring size
  logic [4:0] func_cap[NUM_FUNCS];
  logic [NUM_FUNCS-1:0] func_enable;
  logic [NUM_FUNCS-1:0] flr_waiting;  // an FLR of the function, or of the PF, waits for its set

  // STATE, FROM msl_qm
  ring_idx_t sq_head[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] idle;  // no job of the queue in flight
  logic [NUM_QUEUES-1:0] error;
  logic [NUM_QUEUES-1:0] cpl_error;  // error caused by a completion write
  logic [7:0] dropped[NUM_QUEUES];

  modport regs(
      output sq_base,
      output cq_base,
      output log2_size,
      output bind_func,
      output weight,
      output queue_cap,
      output sq_tail,
      output cq_head,
      output enable,
      output irq_enable,
      output ring_reset,
      output tail_error,
      output func_cap,
      output func_enable,
      output flr_waiting,
      input sq_head,
      input idle,
      input error,
      input cpl_error,
      input dropped
  );
  modport qm(
      input sq_base,
      input cq_base,
      input log2_size,
      input bind_func,
      input weight,
      input queue_cap,
      input sq_tail,
      input cq_head,
      input enable,
      input irq_enable,
      input ring_reset,
      input tail_error,
      input func_cap,
      input func_enable,
      input flr_waiting,
      output sq_head,
      output idle,
      output error,
      output cpl_error,
      output dropped
  );
endinterface
