// Definitions shared by the modules of the host register block
package bk_host_regs_pkg;
  import bk_pkg::*;

  localparam int unsigned WORD_ADDR_W = AXIL_ADDR_W - 2;
  localparam int unsigned REASON_W = 3;
  localparam logic [REASON_W-1:0] REASON_NONE = 3'd0;

  // Accesses that wait for another unit
  typedef enum logic [2:0] {
    REMOTE_NONE,
    REMOTE_COMMIT,
    REMOTE_PUSH,
    REMOTE_CODE,
    REMOTE_STATUS,
    REMOTE_RESULT
  } remote_e;

  // Slot window words that the bus engine and the decode both know
  localparam logic [8:0] W_APPLY_LO = 9'h010;
  localparam logic [8:0] W_APPLY_HI = 9'h011;
  localparam logic [8:0] W_COMMIT = 9'h012;
  localparam logic [8:0] W_COMMIT_STATUS = 9'h013;
  localparam logic [8:0] W_STATUS_INDEX = 9'h020;
  localparam logic [8:0] W_STATUS_STATE = 9'h021;
  localparam logic [8:0] W_STATUS_CN0 = 9'h022;
  localparam logic [8:0] W_STATUS_SLIPS = 9'h023;
  localparam logic [8:0] W_STATUS_LATE = 9'h024;

  // Slot status as the integrity manager returns it
  typedef struct packed {
    bk_role_e role;
    logic [2:0] state;
    logic [GEN_W-1:0] generation;
    logic phase_lock;
    logic valid;
    logic bit_sync;
    logic sec_sync;
    logic freq_lock;
    logic config_pending;
    logic restart_pending;
    logic [15:0] cn0;
    logic [31:0] slip_count;
    logic [31:0] late_count;
  } slot_status_t;

endpackage
