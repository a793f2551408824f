// Acquisition chain types and fixed figures
package bk_acq_pkg;

  // The three acquisition units share these figures, and each uses only some of them
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned POWER_W = 32;
  localparam int unsigned HYP_W = 16;
  localparam int unsigned CAPTURE_ADDR_W = 16;
  localparam int unsigned CAPTURE_SAMPLES = 65536;
  localparam int unsigned CAPTURE_WORD_SAMPLES = 32;
  localparam int unsigned CAPTURE_WORDS = CAPTURE_SAMPLES / CAPTURE_WORD_SAMPLES;
  localparam int unsigned CAPTURE_WORD_W = 8 * CAPTURE_WORD_SAMPLES;
  localparam int unsigned LENGTH_W = 32;
  localparam int unsigned MIN_CYCLES_W = 16;
  localparam int unsigned COHERENT_W = 20;
  localparam int unsigned MAGNITUDE_W = 15;
  localparam int unsigned GROUP_PES = 8;
  localparam int unsigned MAX_BINS = 64;
  localparam int unsigned BIN_W = 7;

  // Fraction bits of the code period that a reacquisition handoff steps by
  localparam int unsigned PERIOD_FRACTION_W = 12;

  // Cycles from a PE's last sample of a pass to the token reading its power
  localparam int unsigned TOKEN_READ_DELAY = 68;
  /* verilator lint_on UNUSEDPARAM */

  // Code sample as it moves down the chain, three registers per PE
  typedef struct packed {
    logic valid;
    logic chip;
    logic coherent_end;
    logic pass_end;
  } code_t;

  // Search state of one bin, carried PE to PE and pass to pass
  typedef struct packed {
    logic [HYP_W-1:0] count;
    logic [HYP_W-1:0] left;
    logic best_valid;
    logic [POWER_W-1:0] best;
    logic [HYP_W-1:0] best_hyp;
    logic back_valid;
    logic [POWER_W-1:0] back;
    logic [HYP_W-1:0] back_hyp;
    logic second_valid;
    logic [POWER_W-1:0] second;
    logic [HYP_W-1:0] second_hyp;
    logic [POWER_W-1:0] last1;
    logic [POWER_W-1:0] last2;
    logic [POWER_W-1:0] first0;
    logic [POWER_W-1:0] first1;
  } token_t;

  // Pass in flight, from the head to the tail
  typedef struct packed {
    logic [BIN_W-1:0] bin;
    logic bin_first;
    logic bin_last;
    logic job_last;
    logic [HYP_W-1:0] active;
  } pass_t;

endpackage
