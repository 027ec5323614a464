// Classes and settings of the P-256 sign testbench at the engine ports
package msl_engine_sign_pkg;
  import msl_pkg::*;
  import msl_ossl_pkg::*;

  // PORT FORMAT
  localparam int FIELD_WORDS = 4;  // P-256 data words, the guard word sits above them
  localparam int SIGN_ENTROPY_WORDS = 6;
  localparam int SEED_BITS = 64 * P256_SEED_WORDS;
  localparam int ST_RD_LATENCY = 2;

  // LIMITS
  // The cycle budget is the requirement. Zeroize takes 128 cycles plus the pulse
  // and done registers, and the next context starts the cycle after done. An abort
  // must end well inside the 2,000-cycle function reset budget, so half of it is allowed.
  localparam longint unsigned SIGN_CYCLE_BUDGET = 60_000;
  localparam int ZEROIZE_LIMIT = 130;
  localparam int ZEROIZE_TIMEOUT = 1_000;
  localparam longint unsigned RESTART_GAP_LIMIT = 1;
  localparam longint unsigned ABORT_LIMIT = 1_000;
  localparam longint unsigned REMAINING_SLACK = 2;
  localparam longint unsigned JOB_TIMEOUT = 3 * SIGN_CYCLE_BUDGET;

  // ABORT POINTS
  typedef enum int {
    ABORT_NONE,
    ABORT_EARLY,
    ABORT_HALFWAY,
    ABORT_LATE
  } abort_point_e;

  localparam longint unsigned ABORT_EARLY_CYCLES = 3;
  localparam longint unsigned ABORT_LATE_MARGIN = 8;
  localparam longint unsigned ABORT_DEFAULT_LENGTH = 40_000;

  localparam int PRINTED_ERRORS = 8;  // per group, the verdict line keeps the first
  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CHECK_CYCLES = 16;

  // VERDICT GROUPS
  localparam string GROUPS[10] = '{
      "p256_sign_random",
      "p256_sign_edges",
      "p256_sign_zero_result",
      "p256_sign_abort",
      "p256_sign_constant_time",
      "p256_sign_cycle_budget",
      "p256_sign_double_buffer",
      "p256_sign_context",
      "p256_sign_control",
      "p256_sign_remaining"
  };

  typedef logic [63:0] words_q[$];

  `include "msl_engine_sign_job.svh"
  `include "msl_engine_sign_driver.svh"
  `include "msl_engine_sign_monitor.svh"
  `include "msl_engine_sign_scoreboard.svh"
  `include "msl_engine_sign_test.svh"
endpackage
