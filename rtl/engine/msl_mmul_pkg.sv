// Slot and preparation states and row placement shared by the multiplier's modules
package msl_mmul_pkg;

  typedef enum logic [2:0] {
    SLOT_FREE   = 3'd0,
    SLOT_LOAD   = 3'd1,
    SLOT_RUN    = 3'd2,
    SLOT_FINISH = 3'd3,
    SLOT_DONE   = 3'd4,
    SLOT_HOLD   = 3'd5
  } slot_state_e;

  // c = b_0 * n' first, then m_0 = a_0 * c, while the operand rows are still arriving
  typedef enum logic [2:0] {
    PREP_C_REQ  = 3'd0,
    PREP_C_WAIT = 3'd1,
    PREP_M_REQ  = 3'd2,
    PREP_M_WAIT = 3'd3,
    PREP_DONE   = 3'd4
  } prep_state_e;

  localparam logic [1:0] TARGET_A = 2'd0;
  localparam logic [1:0] TARGET_B = 2'd1;
  localparam logic [1:0] TARGET_N = 2'd2;
  localparam logic [1:0] TARGET_NP = 2'd3;

  // first row of a slot in a store where small slots come first
  function automatic int unsigned slot_base(input int unsigned slot, input int unsigned small_slots,
                                            input int unsigned small_span,
                                            input int unsigned large_span);
    if (slot < small_slots) return slot * small_span;
    return small_slots * small_span + (slot - small_slots) * large_span;
  endfunction

  function automatic int unsigned slot_span(input int unsigned slot, input int unsigned small_slots,
                                            input int unsigned small_span,
                                            input int unsigned large_span);
    return (slot < small_slots) ? small_span : large_span;
  endfunction

  // Record of a beat carried beside the lanes. A class holds it because a package cannot take
  // parameters, and only its type is used.
  /* verilator lint_off DECLFILENAME */
  virtual class msl_mmul_beat #(
      parameter int unsigned WORD_BITS    = 64,
      parameter int unsigned HALF         = 4,
      parameter int unsigned SLOT_ID_BITS = 4,
      parameter int unsigned BANK_BITS    = 3,
      parameter int unsigned ACC_ROW_BITS = 7
  );
    typedef struct packed {
      logic valid;
      logic stream;  // B words of iteration 0 from the resolve pipe
      logic stream_a;  // a_1 is word 1 of those B words
      logic [SLOT_ID_BITS-1:0] slot;
      logic [6:0] beat;
      logic first;
      logic last;
      logic last_iter;
      logic quot_trigger;
      logic quot_word;  // window word holding t_0 of the next frame, minus one
      logic [6:0] iter;
      msl_pkg::words_t words;
      logic [BANK_BITS-1:0] bank;
      logic [ACC_ROW_BITS-1:0] row;
      logic [ACC_ROW_BITS-1:0] row_next;
      logic [BANK_BITS:0] guard_word;
      logic [WORD_BITS-1:0] a_word;
      logic b_guard;
      logic a_guard;
      logic [HALF-1:0][WORD_BITS-1:0] b_words;
      logic [HALF-1:0][WORD_BITS-1:0] n_words;
      logic mod_entry;
    } beat_t;
  endclass
  /* verilator lint_on DECLFILENAME */

  // Control fields of one slot as its consumers see them, and the events that change them. The
  // operand and digit words stay in arrays of their own.
  /* verilator lint_off DECLFILENAME */
  virtual class msl_mmul_slot #(
      parameter int unsigned WORD_BITS    = 64,
      parameter int unsigned SLOT_ID_BITS = 4,
      parameter int unsigned BANK_BITS    = 3,
      parameter int unsigned ACC_ROW_BITS = 7
  );
    typedef struct packed {
      slot_state_e state;
      prep_state_e prep;
      msl_pkg::mul_cmd_t cmd;
      logic [6:0] beats;
      logic [3:0] rows;
      logic [6:0] iter;
      logic mod;
      logic a_fwd;
      logic b_fwd;
      logic [SLOT_ID_BITS-1:0] a_src;
      logic [SLOT_ID_BITS-1:0] b_src;
      logic a_done;
      logic b_done;
      logic [3:0] a_rows;
      logic [3:0] b_rows;
      logic a0_ok;
      logic b0_ok;
      logic pending;  // digit or m0 on its way, beat not picked
      logic [BANK_BITS-1:0] bank;
      logic [ACC_ROW_BITS-1:0] row;
      logic drain;
      logic [3:0] result;  // rows resolved
    } view_t;

    typedef struct packed {
      logic valid;
      logic [SLOT_ID_BITS-1:0] slot;
      logic [6:0] beat;
      logic last;
      logic last_iter;
      logic [BANK_BITS-1:0] bank;  // frame of the next iteration
      logic [ACC_ROW_BITS-1:0] row;
    } pick_t;

    typedef struct packed {
      logic valid;
      logic [SLOT_ID_BITS-1:0] slot;
      logic modulus;  // c = b_0 * n' rather than m_0
    } pass_t;

    typedef struct packed {
      logic valid;
      logic [SLOT_ID_BITS-1:0] slot;
      logic modulus;
      logic [WORD_BITS-1:0] a_word;
      logic [WORD_BITS-1:0] product;
    } pass_done_t;

    typedef struct packed {
      logic valid;
      logic [SLOT_ID_BITS-1:0] slot;
    } digit_start_t;

    typedef struct packed {
      logic valid;
      logic [SLOT_ID_BITS-1:0] slot;
      logic [WORD_BITS-1:0] a_word;
      logic [WORD_BITS-1:0] digit;
    } digit_t;

    typedef struct packed {
      logic a;
      logic b;
      logic n;
      logic np;
      logic [SLOT_ID_BITS-1:0] slot;
      logic [3:0] row;
      logic guard_row;
      logic [WORD_BITS-1:0] guard_word;
    } arrive_t;

    typedef struct packed {
      logic en;
      logic stream;  // row from the resolve pipe
      logic [SLOT_ID_BITS-1:0] src;
      logic [3:0] row;
    } copy_read_t;

    typedef struct packed {
      logic write;
      logic last;
      logic [SLOT_ID_BITS-1:0] dst;
      logic to_a;
      logic to_b;
      logic [3:0] row;
    } copy_t;

    typedef struct packed {
      logic en;
      logic [SLOT_ID_BITS-1:0] slot;
      logic [3:0] row;
    } row_read_t;

    typedef struct packed {
      logic en;
      logic [SLOT_ID_BITS-1:0] slot;
      logic [6:0] index;
    } word_read_t;
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
