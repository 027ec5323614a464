// Register map, window, fuse layout and job constants of the root-of-trust build
package msl_rot_pkg;
  import msl_pkg::*;

  // REGISTER PORT
  localparam int unsigned ROT_AXIL_ADDR_BITS = 13;  // registers at 0x0000, window at 0x1000
  localparam int unsigned REG_INDEX_BITS = 10;  // 32-bit registers of the register page

  // Register offsets in 32-bit words
  localparam logic [REG_INDEX_BITS-1:0] R_DESC = 10'h000;  // 16 words, 0x000..0x03C
  localparam logic [REG_INDEX_BITS-1:0] R_DOORBELL = 10'h010;  // 0x040
  localparam logic [REG_INDEX_BITS-1:0] R_STATUS = 10'h011;  // 0x044
  localparam logic [REG_INDEX_BITS-1:0] R_IRQ_ENABLE = 10'h012;  // 0x048
  localparam logic [REG_INDEX_BITS-1:0] R_IRQ_STATUS = 10'h013;  // 0x04C
  localparam logic [REG_INDEX_BITS-1:0] R_CPL_TAG = 10'h014;  // 0x050
  localparam logic [REG_INDEX_BITS-1:0] R_CPL_STATUS = 10'h015;  // 0x054
  localparam logic [REG_INDEX_BITS-1:0] R_FUSE_STATUS = 10'h018;  // 0x060
  localparam logic [REG_INDEX_BITS-1:0] R_SLOT_STATUS = 10'h020;  // 32 words, 0x080..0x0FC
  localparam logic [REG_INDEX_BITS-1:0] R_BLOCK_ID = 10'h3C0;  // 0xF00

  localparam logic [31:0] ROT_BLOCK_ID = 32'h4D53_5201;
  localparam int unsigned DESC_WORDS = DESC_BYTES / 4;

  // OPERAND WINDOW
  localparam int unsigned WINDOW_BYTES = 4096;
  localparam int unsigned WINDOW_WORDS = WINDOW_BYTES / 8;
  localparam int unsigned WINDOW_WORD_BITS = $clog2(WINDOW_WORDS);
  localparam int unsigned WINDOW_BANKS = 4;
  localparam int unsigned WINDOW_BANK_WORDS = WINDOW_WORDS / WINDOW_BANKS;

  typedef logic [WINDOW_WORD_BITS-1:0] window_word_t;

  // FUSE PORT
  // Fuse space is word addressed. Word s is the image header of slot s, and key
  // material sits anywhere above the headers.
  localparam int unsigned FUSE_ADDR_BITS = 16;
  localparam int unsigned FUSE_SOURCE_BITS = FUSE_ADDR_BITS + 3;  // byte address bits

  typedef logic [FUSE_ADDR_BITS-1:0] fuse_addr_t;

  // Staging reads of key material name fuse byte b at this base plus b
  localparam addr_t FUSE_SPACE_BASE = 64'h0000_0001_0000_0000;

  // Image header fields
  localparam int unsigned HDR_PRESENT = 63;
  localparam int unsigned HDR_SIZE_LSB = 0;  // [7:0] size code
  localparam int unsigned HDR_BYTES_LSB = 16;  // [31:16] key material length in bytes
  localparam int unsigned HDR_WORD_LSB = 32;  // [47:32] fuse word of the first key byte

  // Load result per slot, in SLOT_STATUS
  typedef enum logic [1:0] {
    LOAD_NONE     = 2'd0,  // no image, or not reached
    LOAD_DONE     = 2'd1,  // KEY_LOAD completed SUCCESS
    LOAD_FUSE_ERR = 2'd2,  // header read failed
    LOAD_REFUSED  = 2'd3   // KEY_LOAD ended with the status in LOAD_STATUS
  } load_result_e;

  // JOB SOURCES
  // Bus jobs run as function 1, so the dispatcher refuses a KEY_LOAD from the
  // bus with PERMISSION. Fuse loads run as function 0 and give slots to function 1.
  localparam func_t BUS_FUNC = func_t'(1);
  localparam func_t LOADER_FUNC = func_t'(0);
  localparam job_t BUS_TAG = job_t'(0);
  localparam job_t LOADER_TAG = job_t'(1);

endpackage
