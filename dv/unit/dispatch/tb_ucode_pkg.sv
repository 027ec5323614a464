// Program table of the dispatcher bench, standing in for the microcode package
package msl_ucode_pkg;
  import msl_pkg::*;

  localparam int unsigned PC_BITS = 13;
  typedef logic [PC_BITS-1:0] pc_t;

  typedef struct packed {
    opcode_e                   op;
    size_e                     size;
    pc_t                       entry;
    logic [REMAINING_BITS-1:0] length;
  } uc_prog_t;

  // Every pair of the specification, but the four-engine build leaves out
  // EC_KEYGEN on P-384 to check NOT_SUPPORTED. The one-engine build defines
  // TB_KEYGEN_P384 and runs that pair to SUCCESS. ECDSA_SIGN on P-256 keeps
  // the length of the real program, which the context choice cases depend on.
`ifdef TB_KEYGEN_P384
  localparam bit KEYGEN_P384_LISTED = 1'b1;
`else
  localparam bit KEYGEN_P384_LISTED = 1'b0;
`endif
  localparam int unsigned NUM_PROGRAMS = KEYGEN_P384_LISTED ? 26 : 25;

  localparam uc_prog_t UCODE_PROGRAMS[NUM_PROGRAMS] = '{
      '{OP_ECDSA_SIGN, SZ_P256, pc_t'(0), 50000},
      '{OP_ECDSA_SIGN, SZ_P384, pc_t'(0), 90000},
      '{OP_ECDSA_SIGN, SZ_P521, pc_t'(0), 160000},
      '{OP_ECDSA_VERIFY, SZ_P256, pc_t'(0), 70000},
      '{OP_ECDSA_VERIFY, SZ_P384, pc_t'(0), 140000},
      '{OP_ECDSA_VERIFY, SZ_P521, pc_t'(0), 250000},
      '{OP_EC_KEYGEN, SZ_P256, pc_t'(0), 45000},
`ifdef TB_KEYGEN_P384
      '{OP_EC_KEYGEN, SZ_P384, pc_t'(0), 80000},
`endif
      '{OP_EC_KEYGEN, SZ_P521, pc_t'(0), 150000},
      '{OP_ECDH, SZ_P256, pc_t'(0), 80000},
      '{OP_ECDH, SZ_P384, pc_t'(0), 150000},
      '{OP_ECDH, SZ_P521, pc_t'(0), 260000},
      '{OP_X25519, SZ_X25519, pc_t'(0), 120000},
      '{OP_RSA_CRT_SIGN, SZ_RSA2048, pc_t'(0), 218000},
      '{OP_RSA_CRT_SIGN, SZ_RSA3072, pc_t'(0), 816500},
      '{OP_RSA_CRT_SIGN, SZ_RSA4096, pc_t'(0), 1900000},
      '{OP_RSA_PUBLIC, SZ_RSA2048, pc_t'(0), 18700},
      '{OP_RSA_PUBLIC, SZ_RSA3072, pc_t'(0), 38800},
      '{OP_RSA_PUBLIC, SZ_RSA4096, pc_t'(0), 67600},
      '{OP_KEY_LOAD, SZ_P256, pc_t'(0), 16},
      '{OP_KEY_LOAD, SZ_P384, pc_t'(0), 16},
      '{OP_KEY_LOAD, SZ_P521, pc_t'(0), 16},
      '{OP_KEY_LOAD, SZ_X25519, pc_t'(0), 16},
      '{OP_KEY_LOAD, SZ_RSA2048, pc_t'(0), 40000},
      '{OP_KEY_LOAD, SZ_RSA3072, pc_t'(0), 80000},
      '{OP_KEY_LOAD, SZ_RSA4096, pc_t'(0), 160000}
  };

endpackage
