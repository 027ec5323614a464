// JOB RECORD
class msl_tb_job;
  localparam int CPL_REQUIRED = 0;
  localparam int CPL_FORBIDDEN = 1;
  localparam int CPL_OPTIONAL = 2;

  int id;
  int queue;
  int func;
  int index;  // SQ slot
  msl_pkg::desc_t desc;
  bit [7:0] allowed[$];  // acceptable completion statuses
  int cpl_rule = CPL_REQUIRED;
  bit fetched;
  bit done;
  bit dropped;
  bit [7:0] status;
  longint doorbell_cycle = -1;
  longint fetch_cycle = -1;
  longint cpl_aw_cycle = -1;
  longint cpl_cycle = -1;
  longint first_stage_cycle = -1;
  longint first_result_cycle = -1;
  int stage_id = -1;  // AXI ID of the first operand read

  // P-256 sign operands and result
  bit is_sign;
  bit [255:0] e;
  bit [255:0] d;
  bit [255:0] qx;
  bit [255:0] qy;
  int entropy_index = -1;  // first word of the job in the consumed stream
  bit [255:0] r;
  bit [255:0] s;
  bit result_checked;

  function bit allows(bit [7:0] code);
    foreach (allowed[i]) if (allowed[i] == code) return 1;
    return 0;
  endfunction

  function string allowed_names();
    string text = "";
    foreach (allowed[i]) text = {text, (i > 0) ? "|" : "", status_name(allowed[i])};
    return text;
  endfunction

  function string describe();
    return $sformatf(
        "job %0d (queue %0d slot %0d op %0h size %0h tag %h)",
        id,
        queue,
        index,
        desc.opcode,
        desc.size,
        desc.tag
    );
  endfunction
endclass

// RESULT CHECK OF A SUBMITTED JOB
class msl_tb_op_check;
  msl_tb_job job;
  byte_queue_t expected;
  string what;
  int out_bytes;
  string sig_prefix;  // Python line of an RSA signature, the result appended
endclass

// DESCRIPTOR BUILDER
function automatic msl_pkg::desc_t make_desc(bit [7:0] opcode, bit [7:0] size, bit key_in_slot,
                                             int slot, bit [31:0] tag, bit [63:0] in_addr,
                                             int in_len, bit [63:0] out_addr, int out_len);
  msl_pkg::desc_t desc = '0;
  desc.opcode = opcode;
  desc.size = size;
  desc.key_in_slot = key_in_slot;
  desc.slot = 5'(slot);
  desc.tag = tag;
  desc.in_addr = in_addr;
  desc.in_len = 32'(in_len);
  desc.out_addr = out_addr;
  desc.out_len = 32'(out_len);
  return desc;
endfunction
