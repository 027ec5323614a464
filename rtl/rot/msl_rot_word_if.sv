// Word access port onto the operand window or the fuse space
interface msl_rot_word_if #(
    parameter int unsigned ADDR_BITS = 9
);
  // REQUEST
  logic                 req_valid;
  logic                 req_ready;
  logic                 req_write;
  logic [ADDR_BITS-1:0] req_addr;  // 64-bit word index
  logic [         63:0] req_data;

  // READ RESPONSE, in request order, always taken
  logic                 rsp_valid;
  logic [         63:0] rsp_data;
  logic                 rsp_err;

  modport client(
      output req_valid,
      input req_ready,
      output req_write,
      output req_addr,
      output req_data,
      input rsp_valid,
      input rsp_data,
      input rsp_err
  );
  modport server(
      input req_valid,
      output req_ready,
      input req_write,
      input req_addr,
      input req_data,
      output rsp_valid,
      output rsp_data,
      output rsp_err
  );
endinterface
