// Shared configuration, widths and the messages that pass between units
package bk_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned lanes;
    int unsigned slots_per_lane;
    int unsigned frame_cycles;
    int unsigned num_pe;
    int unsigned event_depth;
    int unsigned job_depth;
  } bk_cfg_t;

  localparam bk_cfg_t BK_CFG_PRODUCT = '{
      lanes: 4,
      slots_per_lane: 28,
      frame_cycles: 28,
      num_pe: 512,
      event_depth: 64,
      job_depth: 8
  };

  // Test build: frame padded to the lane pipeline depth
  localparam bk_cfg_t BK_CFG_TEST = '{
      lanes: 4,
      slots_per_lane: 4,
      frame_cycles: 16,
      num_pe: 16,
      event_depth: 64,
      job_depth: 8
  };

  // Fixed widths
  localparam int unsigned NUM_STREAMS = 4;
  localparam int unsigned FRAME_CYCLE_W = 5;
  localparam int unsigned SAMPLE_W = 4;
  localparam int unsigned SAMPLE_INDEX_W = 48;
  localparam int unsigned SLOT_W = 7;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned MAX_SLOTS = 112;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned CARR_FREQ_W = 32;
  localparam int unsigned CARR_PHASE_W = 64;
  localparam int unsigned CODE_RATE_W = 32;
  localparam int unsigned CHIP_W = 14;
  localparam int unsigned CHIP_FRAC_W = 32;
  localparam int unsigned REL_PHASE_W = 48;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned PERIODS_W = 5;
  localparam int unsigned SPACING_W = 5;
  localparam int unsigned COEF_SET_W = 3;
  localparam int unsigned NUM_COEF_SETS = 8;
  localparam int unsigned COEF_WORDS = 16;
  localparam int unsigned NUM_THRESHOLD_WORDS = 16;
  localparam int unsigned TAP_INDEX_W = 4;
  localparam int unsigned NUM_TAP_ENTRIES = 16;
  localparam int unsigned LFSR_W = 14;
  localparam int unsigned SEC_INDEX_W = 3;
  localparam int unsigned NUM_SEC_ENTRIES = 8;
  localparam int unsigned SEC_LEN_W = 8;
  localparam int unsigned SEC_MAX_LEN = 128;
  localparam int unsigned MEM_CODES = 14;
  localparam int unsigned MEM_CODE_CHIPS = 4096;
  localparam int unsigned CODE_WORD_CHIPS = 32;
  localparam int unsigned CODE_WORDS_PER_LANE = MEM_CODES * MEM_CODE_CHIPS / CODE_WORD_CHIPS;
  localparam int unsigned CODE_ADDR_W = 11;
  localparam int unsigned EVENT_DETAIL_W = 24;
  localparam int unsigned UPDATE_DELAY = 256;
  localparam int unsigned MIN_DUMP_SAMPLES = 512;
  localparam int unsigned MIN_EPOCH_SAMPLES = 1024;
  localparam int unsigned RECORD_BITS = 512;

  // Host interface widths
  localparam int unsigned AXIL_ADDR_W = 20;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ID_W = 4;

  // Samples
  typedef logic signed [SAMPLE_W-1:0] bk_sample_t;

  typedef struct packed {
    bk_sample_t i;
    bk_sample_t q;
  } bk_iq_t;

  // One sample of all four streams, as it enters every frame
  typedef struct packed {
    logic [SAMPLE_INDEX_W-1:0] index;
    logic blank;
    logic blanked;
    bk_iq_t [NUM_STREAMS-1:0] stream;
  } bk_frame_t;

  // Slot configuration
  typedef enum logic [1:0] {
    ROLE_OFF    = 2'd0,
    ROLE_SINGLE = 2'd1,
    ROLE_MASTER = 2'd2,
    ROLE_SLAVE  = 2'd3
  } bk_role_e;

  typedef enum logic {
    CODE_SRC_MEMORY = 1'b0,
    CODE_SRC_GOLD   = 1'b1
  } bk_code_src_e;

  typedef struct packed {
    bk_role_e role;
    logic antenna;
    logic band;
    bk_code_src_e code_src;
    logic [TAP_INDEX_W-1:0] code_index;
    logic [CHIP_W-1:0] code_length;
    logic [LFSR_W-1:0] lfsr1_init;
    logic [LFSR_W-1:0] lfsr2_init;
    logic boc;
    logic sec_enable;
    logic [SEC_INDEX_W-1:0] sec_index;
    logic [PERIODS_W-1:0] periods;
    logic [SPACING_W-1:0] spacing;
    logic [COEF_SET_W-1:0] pull_in_set;
    logic [COEF_SET_W-1:0] track_set;
    logic signed [CARR_FREQ_W-1:0] carr_freq;
    logic [CODE_RATE_W-1:0] code_rate;
    logic signed [CARR_FREQ_W-1:0] rel_freq;
  } bk_slot_cfg_t;

  // Gold tap table entry
  typedef struct packed {
    logic [3:0] length;
    logic [LFSR_W-1:0] taps1;
    logic [LFSR_W-1:0] taps2;
    logic [LFSR_W-1:0] reset_count;
  } bk_tap_entry_t;

  // Secondary-code table entry
  typedef struct packed {
    logic [SEC_LEN_W-1:0]   length;
    logic [SEC_MAX_LEN-1:0] chips;
  } bk_sec_entry_t;

  // Host commit of the staging area: first is the single or master, second the slave
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic pair;
    logic start;
    logic [SAMPLE_INDEX_W-1:0] apply_index;
    bk_slot_cfg_t first;
    bk_slot_cfg_t second;
  } bk_commit_t;

  // Host access to a lane's code RAM
  typedef struct packed {
    logic write;
    logic [LANE_W-1:0] lane;
    logic [CODE_ADDR_W-1:0] addr;
    logic [CODE_WORD_CHIPS-1:0] wdata;
  } bk_code_req_t;

  typedef struct packed {
    logic [CODE_WORD_CHIPS-1:0] rdata;
    logic parity_error;
  } bk_code_rsp_t;

  // Pair or single dump, one chain job
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    bk_role_e role;
    logic [GEN_W-1:0] generation;
    logic restarted;
    logic slave_restarted;
    logic [SAMPLE_INDEX_W-1:0] index;
    logic [PERIODS_W-1:0] periods;
    logic [21:0] samples;
    logic degraded;
    logic signed [ACC_W-1:0] early_i;
    logic signed [ACC_W-1:0] early_q;
    logic signed [ACC_W-1:0] prompt_i;
    logic signed [ACC_W-1:0] prompt_q;
    logic signed [ACC_W-1:0] late_i;
    logic signed [ACC_W-1:0] late_q;
    logic signed [ACC_W-1:0] slave_i;
    logic signed [ACC_W-1:0] slave_q;
    logic signed [CARR_FREQ_W-1:0] carr_freq;
    logic [CODE_RATE_W-1:0] code_rate;
    logic signed [CARR_FREQ_W-1:0] rel_freq;
    logic [SEC_LEN_W-1:0] sec_count;
    logic sec_sync;
    logic full_periods;
  } bk_dump_t;

  // Loop update, due UPDATE_DELAY samples after its dump
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0] generation;
    logic [SAMPLE_INDEX_W-1:0] apply_index;
    logic seq;
    logic signed [CARR_FREQ_W-1:0] carr_freq;
    logic [CODE_RATE_W-1:0] code_rate;
    logic signed [CARR_FREQ_W-1:0] rel_freq;
    logic signed [CARR_FREQ_W-1:0] rel_phase_step;
    logic [PERIODS_W-1:0] epoch_adjust;
    logic [SEC_LEN_W-1:0] sec_adjust;
    logic sec_sync;
    logic full_periods;
  } bk_update_t;

  // Restart of a slot: channel start or acquisition handoff
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0] generation;
    logic [SAMPLE_INDEX_W-1:0] apply_index;
    logic signed [CARR_FREQ_W-1:0] carr_freq;
    logic [CODE_RATE_W-1:0] code_rate;
  } bk_restart_t;

  // Slot state after an epoch sample, streamed to the measurement unit
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    bk_role_e role;
    logic restarted;
    logic [CHIP_W-1:0] chip;
    logic [CHIP_FRAC_W-1:0] chip_frac;
    logic [CARR_PHASE_W-1:0] carr_phase;
    logic signed [CARR_FREQ_W-1:0] carr_freq;
    logic [CODE_RATE_W-1:0] code_rate;
    logic signed [REL_PHASE_W-1:0] rel_phase;
  } bk_snapshot_t;

  // Loop modes chosen per job by the integrity manager
  typedef enum logic [1:0] {
    LOOP_PULL_IN = 2'd0,
    LOOP_TRACK   = 2'd1,
    LOOP_COAST   = 2'd2,
    LOOP_SEED    = 2'd3
  } bk_loop_mode_e;

  // Discriminators and new NCO words from the loop processor
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    bk_role_e role;
    logic [GEN_W-1:0] generation;
    logic [SAMPLE_INDEX_W-1:0] index;
    logic signed [15:0] carr_disc;
    logic signed [15:0] freq_disc;
    logic signed [15:0] code_disc;
    logic signed [15:0] rel_disc;
    logic [31:0] prompt_mag;
    logic [31:0] slave_mag;
    logic signed [CARR_FREQ_W-1:0] carr_freq;
    logic [CODE_RATE_W-1:0] code_rate;
    logic signed [CARR_FREQ_W-1:0] rel_freq;
    logic signed [CARR_FREQ_W-1:0] rel_phase_step;
    logic signed [15:0] prompt_angle;
    logic state_error;
  } bk_loop_out_t;

  // Channel states
  typedef enum logic [2:0] {
    CH_OFF      = 3'd0,
    CH_PULL_IN  = 3'd1,
    CH_TRACK    = 3'd2,
    CH_DEGRADED = 3'd3,
    CH_LOST     = 3'd4
  } bk_ch_state_e;

  typedef enum logic [2:0] {
    SL_WAIT_MASTER = 3'd0,
    SL_SEED        = 3'd1,
    SL_TRACK       = 3'd2,
    SL_DEGRADED    = 3'd3,
    SL_LOST        = 3'd4
  } bk_slave_state_e;

  // Events
  typedef enum logic [3:0] {
    EV_FE_UNDERFLOW   = 4'd0,
    EV_FE_OVERFLOW    = 4'd1,
    EV_FE_WINDOW      = 4'd2,
    EV_DUMP_OVERRUN   = 4'd3,
    EV_LATE_UPDATE    = 4'd4,
    EV_SLIP           = 4'd5,
    EV_STATE          = 4'd6,
    EV_STATE_PARITY   = 4'd7,
    EV_CODE_PARITY    = 4'd8,
    EV_HANDOFF        = 4'd9,
    EV_HANDOFF_CANCEL = 4'd10,
    EV_ACQ_DONE       = 4'd11,
    EV_EPOCH_SKIP     = 4'd12,
    EV_RING_DROP      = 4'd13,
    EV_FE_GAP         = 4'd14,
    EV_FE_BLANK       = 4'd15
  } bk_event_type_e;

  typedef struct packed {
    bk_event_type_e kind;
    logic [SLOT_W-1:0] slot;
    logic [EVENT_DETAIL_W-1:0] detail;
    logic [SAMPLE_INDEX_W-1:0] index;
  } bk_event_t;

  // Acquisition job, as pushed by software or made by reacquisition
  typedef struct packed {
    logic [1:0] stream;
    logic reacq;
    logic reuse;
    bk_code_src_e code_src;
    logic [1:0] code_lane;
    logic [TAP_INDEX_W-1:0] code_index;
    logic [CHIP_W-1:0] code_length;
    logic [LFSR_W-1:0] lfsr1_init;
    logic [LFSR_W-1:0] lfsr2_init;
    logic [15:0] period_samples;
    logic [CODE_RATE_W-1:0] code_rate;
    logic signed [CARR_FREQ_W-1:0] center_freq;
    logic signed [CARR_FREQ_W-1:0] bin_step;
    logic [6:0] bin_count;
    logic [15:0] hyp_start;
    logic [15:0] hyp_count;
    logic [7:0] coherent;
    logic [7:0] noncoherent;
    logic [2:0] shift;
    logic signed [CARR_FREQ_W-1:0] capture_freq;
    logic [31:0] threshold;
    logic [15:0] ratio;
    logic target_valid;
    logic [SLOT_W-1:0] target_slot;
  } bk_acq_job_t;

  // Best and runner-up of one bin
  typedef struct packed {
    logic [6:0]  bin;
    logic [15:0] best_hyp;
    logic [31:0] best_power;
    logic [15:0] second_hyp;
    logic [31:0] second_power;
  } bk_acq_bin_t;

  // Slot status read by the host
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
  } bk_slot_status_t;

  // Measurement record, 64 bytes in eight 64-bit words
  typedef struct packed {
    logic [63:0] word7;
    logic [63:0] word6;
    logic [63:0] word5;
    logic [63:0] word4;
    logic [63:0] word3;
    logic [63:0] word2;
    logic [63:0] word1;
    logic [63:0] word0;
  } bk_record_t;

  // Slot status as of its last dump at or before an epoch, read for measurement records
  typedef struct packed {
    logic [2:0] state;
    logic [GEN_W-1:0] generation;
    logic valid;
    logic phase_lock;
    logic bit_sync;
    logic sec_sync;
    logic slip;
    logic [15:0] cn0;
    logic [31:0] slip_count;
    logic locked;
    logic [SAMPLE_INDEX_W-1:0] lock_start;
  } bk_meas_status_t;

  // Reacquisition request of a LOST master or single, with the slot's generation as read
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SAMPLE_INDEX_W-1:0] index;
    logic signed [CARR_FREQ_W-1:0] carr_freq;
    logic [CODE_RATE_W-1:0] code_rate;
    logic [GEN_W-1:0] generation;
  } bk_reacq_t;

endpackage
