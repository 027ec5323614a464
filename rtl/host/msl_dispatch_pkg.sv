// Job records and constants shared by the dispatcher units
package msl_dispatch_pkg;
  import msl_pkg::*;

  // Context indices, engine numbers and AXI IDs are sized for the largest
  // build, so a smaller one keeps the same ID map
  localparam int unsigned MAX_CONTEXTS = MAX_ENGINES * NUM_CTX;
  localparam int unsigned CTX_INDEX_BITS = $clog2(MAX_CONTEXTS);
  localparam int unsigned ENGINE_BITS = $clog2(MAX_ENGINES);
  localparam int unsigned GEN_BITS = 16;

  typedef logic [CTX_INDEX_BITS-1:0] ctx_index_t;
  typedef logic [ENGINE_BITS-1:0] engine_t;
  typedef logic [GEN_BITS-1:0] gen_t;

  // KEY_LOAD staging reads use the first ID above the context IDs
  localparam axi_id_t KEY_LOAD_ID = axi_id_t'(1 + MAX_CONTEXTS);

  // P-256 group order n, from the curve constant table
  localparam logic [255:0] P256_ORDER = msl_curve_pkg::CONST_ROM[msl_curve_pkg::C_P256_N][255:0];

  // Decoded job, as queued for staging
  typedef struct packed {
    job_t    tag;
    func_t   func;
    opcode_e op;
    size_e   size;
    logic    key_in_slot;
    slot_t   slot;
    gen_t    gen;          // slot generation seen at decode
    addr_t   in_addr;
    addr_t   out_addr;
  } djob_t;

  typedef enum logic [1:0] {
    FIN_STAGED,  // context ready to start
    FIN_HOLD,    // ended early, status in the record
    FIN_DROP     // dropped by a function reset, no end
  } fin_kind_e;

  // Engine program result to job status
  function automatic status_e eng_to_status(input eng_status_e result);
    case (result)
      ENG_OK:            return STS_SUCCESS;
      ENG_ZERO_RESULT:   return STS_ZERO_RESULT;
      ENG_SIG_INVALID:   return STS_SIGNATURE_INVALID;
      ENG_INVALID_INPUT: return STS_INVALID_INPUT;
      default:           return STS_FAULT;
    endcase
  endfunction

endpackage
