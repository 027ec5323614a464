// CONSTANT-TIME SWEEP CASE
// One job of a sweep: its input buffer, the expected result, and the entropy
// words it takes in stream order.
class msl_tb_ct_case;
  string name;
  int slot = -1;
  byte_queue_t in_bytes;
  byte_queue_t expected;
  bit [63:0] words[$];
endclass
