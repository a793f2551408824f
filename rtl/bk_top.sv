// Banksia-GNSS baseband top
module bk_top
  import bk_pkg::*;
#(
    parameter int unsigned SLOTS_PER_LANE = 28,
    localparam bk_cfg_t CFG = SLOTS_PER_LANE == 4 ? BK_CFG_TEST : BK_CFG_PRODUCT
) (
    input logic clk,
    input logic rst_n,
    input logic fe_clk,
    input logic fe_rst_n,

    input logic        fe_valid,
    input logic [31:0] fe_data,

    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [           7:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    output logic irq
);

  localparam int unsigned NUM_RINGS = 3;
  localparam int unsigned RING_INDEX_W = 16;
  localparam int unsigned UNIT_COUNTERS = 12;
  localparam int unsigned NUM_PARTNERS = MAX_SLOTS / 2;
  localparam int unsigned PAIR_W = SLOT_W - 1;
  localparam int unsigned RESULT_BIN_W = 6;
  localparam int unsigned SLOT_STATUS_W = 96;

  if (SLOTS_PER_LANE != 4 && SLOTS_PER_LANE != 28) begin : g_bad_size
    $error("bk_top builds with 28 slots per lane, or 4 for tests; got %0d", SLOTS_PER_LANE);
  end

  // Reset release and parity total
  //
  // Each unit has its own copy of the core reset release, so no reset net runs from one flop to
  // every unit across the die.
  localparam int unsigned RESET_FE = 0;
  localparam int unsigned RESET_HOST = 1;
  localparam int unsigned RESET_CORR = 2;
  localparam int unsigned RESET_LOOP = 3;
  localparam int unsigned RESET_LOCK = 4;
  localparam int unsigned RESET_INTEG = 5;
  localparam int unsigned RESET_MEAS = 6;
  localparam int unsigned RESET_DMA = 7;
  localparam int unsigned RESET_SNAP = 8;
  localparam int unsigned RESET_ACQ = 9;
  localparam int unsigned RESET_ACQQ = 10;
  localparam int unsigned RESET_READERS = 11;

  logic [RESET_READERS-1:0] core_rst_n;
  logic fe_side_rst_n;
  logic [bk_corr_pkg::COUNT_W-1:0] state_parity_count;
  logic [31:0] lock_parity_count;
  logic [31:0] integ_parity_count;
  logic [31:0] parity_total;

  bk_glue #(
      .UNIT_RESETS (RESET_READERS),
      .CORR_COUNT_W(bk_corr_pkg::COUNT_W)
  ) u_glue (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_clk            (fe_clk),
      .fe_rst_n          (fe_rst_n),
      .unit_rst_n        (core_rst_n),
      .fe_side_rst_n     (fe_side_rst_n),
      .corr_parity_count (state_parity_count),
      .lock_parity_count (lock_parity_count),
      .integ_parity_count(integ_parity_count),
      .parity_total      (parity_total)
  );

  // Sample ingress
  logic frame_start;
  logic [FRAME_CYCLE_W-1:0] frame_cycle;
  bk_frame_t frame;
  bk_frame_t lane_frame;
  logic underflow_pulse;
  logic overflow_pulse;
  logic [31:0] underflow_count;
  logic [31:0] overflow_count;
  logic [31:0] gap_count;
  logic primed;
  logic [3:0] dc_shift;
  logic core_enable;
  logic gap_event_off;
  logic blank_event_off;
  logic [NUM_STREAMS-1:0][7:0] blank_threshold;
  logic [NUM_STREAMS-1:0][7:0] blank_hold;
  logic [23:0] window_length;
  logic window_restart;
  logic [6:0] hist_read_bin;
  logic gap_pulse;
  logic blank_pulse;
  logic stuck_pulse;
  logic window_pulse;
  logic fe_event_valid;
  logic fe_event_ready;
  bk_event_t fe_event;
  logic [NUM_STREAMS-1:0][31:0] blank_count;
  logic [31:0] gap_run_count;
  logic [31:0] blank_run_count;
  logic [15:0] window_sequence;
  logic window_valid;
  logic [SAMPLE_INDEX_W-1:0] window_end;
  logic [31:0] stuck_status;
  logic [31:0] stuck_level;
  logic [23:0] hist_read_data;
  logic [5:0] fe_irq;

  bk_fe #(
      .CFG    (CFG),
      .frame_t(bk_frame_t),
      .event_t(bk_event_t)
  ) u_fe (
      .clk            (clk),
      .rst_n          (core_rst_n[RESET_FE]),
      .fe_clk         (fe_clk),
      .fe_rst_n       (fe_side_rst_n),
      .fe_valid       (fe_valid),
      .fe_data        (fe_data),
      .dc_shift       (dc_shift),
      .core_enable    (core_enable),
      .blank_threshold(blank_threshold),
      .blank_hold     (blank_hold),
      .window_length  (window_length),
      .window_restart (window_restart),
      .gap_event_off  (gap_event_off),
      .blank_event_off(blank_event_off),
      .hist_read_bin  (hist_read_bin),
      .hist_read_data (hist_read_data),
      .frame_start    (frame_start),
      .frame_cycle    (frame_cycle),
      .frame          (frame),
      .lane_frame     (lane_frame),
      .underflow_pulse(underflow_pulse),
      .overflow_pulse (overflow_pulse),
      .gap_pulse      (gap_pulse),
      .blank_pulse    (blank_pulse),
      .stuck_pulse    (stuck_pulse),
      .window_pulse   (window_pulse),
      .underflow_count(underflow_count),
      .overflow_count (overflow_count),
      .gap_count      (gap_count),
      .blank_count    (blank_count),
      .gap_run_count  (gap_run_count),
      .blank_run_count(blank_run_count),
      .window_sequence(window_sequence),
      .window_valid   (window_valid),
      .window_end     (window_end),
      .stuck_status   (stuck_status),
      .stuck_level    (stuck_level),
      .event_valid    (fe_event_valid),
      .event_ready    (fe_event_ready),
      .fe_event       (fe_event),
      .primed         (primed)
  );

  // Ingress interrupt sources, in the order of their IRQ_STATUS bits
  assign fe_irq = {
    window_pulse, blank_pulse, stuck_pulse, gap_pulse, overflow_pulse, underflow_pulse
  };

  // Host registers
  logic event_pushed;
  logic event_dropped;
  logic [NUM_RINGS-1:0] ring_advanced;
  logic [NUM_RINGS-1:0] ring_dropped;
  logic acq_done;
  logic epoch_taken;
  logic epoch_skipped;
  logic event_valid;
  bk_event_t event_head;
  logic event_pop;
  logic [UNIT_COUNTERS-1:0][31:0] unit_counters;
  logic [SAMPLE_INDEX_W-1:0] epoch_next;
  logic [31:0] epoch_period;
  logic epoch_enable;
  logic [SAMPLE_INDEX_W-1:0] epoch_last;
  logic commit_valid;
  logic commit_ready;
  bk_commit_t commit;
  logic commit_written_valid;
  bk_commit_t commit_written;
  logic status_req_valid;
  logic [SLOT_W-1:0] status_req_slot;
  logic status_rsp_valid;
  logic [SLOT_STATUS_W-1:0] status_rsp;
  logic code_req_valid;
  logic code_req_ready;
  bk_code_req_t code_req;
  logic code_rsp_valid;
  bk_code_rsp_t code_rsp;
  bk_tap_entry_t [NUM_TAP_ENTRIES-1:0] tap_table;
  bk_sec_entry_t [NUM_SEC_ENTRIES-1:0] sec_table;
  logic [NUM_COEF_SETS-1:0][COEF_WORDS-1:0][31:0] coef_sets;
  logic [NUM_THRESHOLD_WORDS-1:0][31:0] thresholds;
  logic [31:0] band_ratio;
  logic [NUM_PARTNERS-1:0] partner_enable;
  logic [NUM_PARTNERS-1:0][PAIR_W-1:0] partner_pair;
  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_base;
  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_size;
  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_read_index;
  logic [NUM_RINGS-1:0] ring_enable;
  logic [NUM_RINGS-1:0] ring_error_clear;
  logic [NUM_RINGS-1:0][RING_INDEX_W-1:0] ring_write_index;
  logic [NUM_RINGS-1:0] ring_error;
  logic [NUM_RINGS-1:0][31:0] ring_drop_count;
  logic [3:0] dma_awcache;
  logic [2:0] dma_awprot;
  logic [2:0] dma_outstanding;
  logic job_valid;
  logic job_ready;
  bk_acq_job_t job;
  logic job_queue_full;
  logic [3:0] job_queue_level;
  logic acq_busy;
  logic capture_valid;
  logic capture_reacq;
  logic [1:0] capture_stream;
  logic [31:0] reacq_delay;
  bk_acq_job_t reacq_settings;
  logic result_req_valid;
  logic [RESULT_BIN_W-1:0] result_req_bin;
  logic result_rsp_valid;
  bk_acq_bin_t result_rsp;

  bk_host_regs #(
      .CFG        (CFG),
      .commit_t   (bk_commit_t),
      .code_req_t (bk_code_req_t),
      .code_rsp_t (bk_code_rsp_t),
      .event_t    (bk_event_t),
      .acq_job_t  (bk_acq_job_t),
      .acq_bin_t  (bk_acq_bin_t),
      .tap_entry_t(bk_tap_entry_t),
      .sec_entry_t(bk_sec_entry_t)
  ) u_host (
      .clk             (clk),
      .rst_n           (core_rst_n[RESET_HOST]),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .core_enable     (core_enable),
      .dc_shift        (dc_shift),
      .primed          (primed),
      .sample_index    (frame.index),
      .underflow_count (underflow_count),
      .overflow_count  (overflow_count),
      .gap_count       (gap_count),
      .gap_event_off   (gap_event_off),
      .blank_event_off (blank_event_off),
      .blank_threshold (blank_threshold),
      .blank_hold      (blank_hold),
      .window_length   (window_length),
      .window_restart  (window_restart),
      .blank_count     (blank_count),
      .gap_run_count   (gap_run_count),
      .blank_run_count (blank_run_count),
      .window_sequence (window_sequence),
      .window_valid    (window_valid),
      .window_end      (window_end),
      .stuck_status    (stuck_status),
      .stuck_level     (stuck_level),
      .hist_read_bin   (hist_read_bin),
      .hist_read_data  (hist_read_data),
      .fe_irq          (fe_irq),
      .event_pushed    (event_pushed),
      .event_dropped   (event_dropped),
      .ring_advanced   (ring_advanced),
      .ring_dropped    (ring_dropped),
      .acq_done        (acq_done),
      .epoch_taken     (epoch_taken),
      .epoch_skipped   (epoch_skipped),
      .irq             (irq),
      .event_valid     (event_valid),
      .event_head      (event_head),
      .event_pop       (event_pop),
      .unit_counters   (unit_counters),
      .epoch_next      (epoch_next),
      .epoch_period    (epoch_period),
      .epoch_enable    (epoch_enable),
      .epoch_last      (epoch_last),
      .commit_valid    (commit_valid),
      .commit_ready    (commit_ready),
      .commit_written  (commit_written_valid),
      .commit          (commit),
      .status_req_valid(status_req_valid),
      .status_req_slot (status_req_slot),
      .status_rsp_valid(status_rsp_valid),
      .status_rsp      (status_rsp),
      .code_req_valid  (code_req_valid),
      .code_req_ready  (code_req_ready),
      .code_req        (code_req),
      .code_rsp_valid  (code_rsp_valid),
      .code_rsp        (code_rsp),
      .tap_table       (tap_table),
      .sec_table       (sec_table),
      .coef_sets       (coef_sets),
      .thresholds      (thresholds),
      .band_ratio      (band_ratio),
      .partner_enable  (partner_enable),
      .partner_pair    (partner_pair),
      .ring_base       (ring_base),
      .ring_size       (ring_size),
      .ring_read_index (ring_read_index),
      .ring_enable     (ring_enable),
      .ring_error_clear(ring_error_clear),
      .ring_write_index(ring_write_index),
      .ring_error      (ring_error),
      .ring_drop_count (ring_drop_count),
      .dma_awcache     (dma_awcache),
      .dma_awprot      (dma_awprot),
      .dma_outstanding (dma_outstanding),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job             (job),
      .job_queue_full  (job_queue_full),
      .job_queue_level (job_queue_level),
      .acq_busy        (acq_busy),
      .capture_valid   (capture_valid),
      .capture_reacq   (capture_reacq),
      .capture_stream  (capture_stream),
      .reacq_delay     (reacq_delay),
      .reacq_settings  (reacq_settings),
      .result_req_valid(result_req_valid),
      .result_req_bin  (result_req_bin),
      .result_rsp_valid(result_rsp_valid),
      .result_rsp      (result_rsp)
  );

  // Lanes and code RAMs
  logic dump_valid;
  logic dump_ready;
  bk_dump_t dump;
  logic [CFG.lanes-1:0] snapshot_valid;
  bk_snapshot_t [CFG.lanes-1:0] snapshot;
  logic corr_event_valid;
  logic corr_event_ready;
  bk_event_t corr_event;
  logic [CFG.lanes-1:0] state_error_valid;
  logic [CFG.lanes-1:0][SLOT_W-1:0] state_error_slot;
  bk_corr_pkg::table_e [CFG.lanes-1:0] state_error_table;
  logic update_valid;
  logic update_ready;
  bk_update_t update;
  logic restart_valid;
  logic restart_ready;
  bk_restart_t restart;
  logic restart_hold;
  logic restart_written_valid;
  logic [SLOT_W-1:0] restart_written_slot;
  logic restart_written_pair;
  logic [GEN_W-1:0] restart_written_generation;
  logic [CFG.lanes-1:0] setback_valid;
  logic [CFG.lanes-1:0][SLOT_W-1:0] setback_slot;
  logic [CFG.lanes-1:0][GEN_W-1:0] setback_generation;
  logic epoch_arm;
  logic [SAMPLE_INDEX_W-1:0] epoch_index;
  logic [SLOT_W-1:0] corr_status_slot;
  bk_role_e status_role;
  logic [GEN_W-1:0] status_generation;
  logic status_config_pending;
  logic status_restart_pending;
  logic [bk_corr_pkg::COUNT_W-1:0] overrun_count;
  logic [bk_corr_pkg::COUNT_W-1:0] late_count;
  logic [bk_corr_pkg::COUNT_W-1:0] discard_count;
  logic [bk_corr_pkg::COUNT_W-1:0] code_parity_count;
  logic [bk_corr_pkg::COUNT_W-1:0] corr_event_drop_count;
  logic acq_copy_start;
  logic [LANE_W-1:0] acq_copy_lane;
  logic [TAP_INDEX_W-1:0] acq_copy_code;
  logic acq_copy_busy;
  logic acq_copy_error;
  bk_code_src_e acq_code_src;
  logic [TAP_INDEX_W-1:0] acq_code_index;
  logic [CHIP_W-1:0] acq_code_length;
  logic [LFSR_W-1:0] acq_lfsr1_init;
  logic [LFSR_W-1:0] acq_lfsr2_init;
  logic acq_code_restart;
  logic acq_code_advance;
  logic acq_code_chip;

  bk_corr #(
      .CFG        (CFG),
      .frame_t    (bk_frame_t),
      .commit_t   (bk_commit_t),
      .restart_t  (bk_restart_t),
      .update_t   (bk_update_t),
      .code_req_t (bk_code_req_t),
      .code_rsp_t (bk_code_rsp_t),
      .dump_t     (bk_dump_t),
      .snapshot_t (bk_snapshot_t),
      .event_t    (bk_event_t),
      .tap_entry_t(bk_tap_entry_t),
      .sec_entry_t(bk_sec_entry_t)
  ) u_corr (
      .clk                       (clk),
      .rst_n                     (core_rst_n[RESET_CORR]),
      .frame_start               (frame_start),
      .frame_cycle               (frame_cycle),
      .frame                     (lane_frame),
      .commit_valid              (commit_valid),
      .commit_ready              (commit_ready),
      .commit                    (commit),
      .restart_valid             (restart_valid),
      .restart_ready             (restart_ready),
      .restart                   (restart),
      .restart_hold              (restart_hold),
      .update_valid              (update_valid),
      .update_ready              (update_ready),
      .update                    (update),
      .code_req_valid            (code_req_valid),
      .code_req_ready            (code_req_ready),
      .code_req                  (code_req),
      .code_rsp_valid            (code_rsp_valid),
      .code_rsp                  (code_rsp),
      .tap_table                 (tap_table),
      .sec_table                 (sec_table),
      .epoch_arm                 (epoch_arm),
      .epoch_index               (epoch_index),
      .dump_valid                (dump_valid),
      .dump_ready                (dump_ready),
      .dump                      (dump),
      .snapshot_valid            (snapshot_valid),
      .snapshot                  (snapshot),
      .event_valid               (corr_event_valid),
      .event_ready               (corr_event_ready),
      .event_out                 (corr_event),
      .state_error_valid         (state_error_valid),
      .state_error_slot          (state_error_slot),
      .state_error_table         (state_error_table),
      .status_slot               (corr_status_slot),
      .status_role               (status_role),
      .status_generation         (status_generation),
      .status_config_pending     (status_config_pending),
      .status_restart_pending    (status_restart_pending),
      .commit_written_valid      (commit_written_valid),
      .commit_written            (commit_written),
      .restart_written_valid     (restart_written_valid),
      .restart_written_slot      (restart_written_slot),
      .restart_written_pair      (restart_written_pair),
      .restart_written_generation(restart_written_generation),
      .setback_valid             (setback_valid),
      .setback_slot              (setback_slot),
      .setback_generation        (setback_generation),
      .overrun_count             (overrun_count),
      .late_count                (late_count),
      .discard_count             (discard_count),
      .state_parity_count        (state_parity_count),
      .code_parity_count         (code_parity_count),
      .event_drop_count          (corr_event_drop_count),
      .acq_copy_start            (acq_copy_start),
      .acq_copy_lane             (acq_copy_lane),
      .acq_copy_code             (acq_copy_code),
      .acq_copy_busy             (acq_copy_busy),
      .acq_copy_error            (acq_copy_error),
      .acq_code_src              (acq_code_src),
      .acq_code_index            (acq_code_index),
      .acq_code_length           (acq_code_length),
      .acq_lfsr1_init            (acq_lfsr1_init),
      .acq_lfsr2_init            (acq_lfsr2_init),
      .acq_code_restart          (acq_code_restart),
      .acq_code_advance          (acq_code_advance),
      .acq_code_chip             (acq_code_chip)
  );

  // Dump chain: loop processor, lock detector, integrity manager and update writer
  logic loop_job_valid;
  logic loop_job_ready;
  bk_dump_t loop_job_dump;
  bk_loop_mode_e loop_job_mode;
  bk_loop_mode_e loop_job_rel_mode;
  logic [COEF_SET_W-1:0] loop_job_pull_in_set;
  logic [COEF_SET_W-1:0] loop_job_track_set;
  logic loop_out_valid;
  logic loop_out_ready;
  bk_loop_out_t loop_out;
  logic loop_wb_valid;
  logic [SLOT_W-1:0] loop_wb_slot;
  logic loop_wb_accept;
  logic ctx_valid;
  bk_integ_pkg::bk_ctx_t ctx;
  logic lock_valid;
  logic lock_ready;
  bk_integ_pkg::bk_lock_result_t lock_result;
  logic nav_valid;
  logic nav_ready;
  bk_record_t nav_packet;
  logic [31:0] nav_drop_count;
  logic reacq_valid;
  logic reacq_ready;
  bk_reacq_t reacq;
  logic [CFG.lanes*CFG.slots_per_lane-1:0] lost_map;
  logic band_valid;
  logic band_ready;
  logic [SLOT_W-1:0] band_slot;
  logic signed [REL_PHASE_W-1:0] band_phase;
  logic band_end;
  logic verdict_valid;
  logic [CFG.lanes*CFG.slots_per_lane-1:0] verdict_slip;
  logic meas_status_req_valid;
  logic meas_status_req_ready;
  logic [SLOT_W-1:0] meas_status_req_slot;
  logic meas_status_rsp_valid;
  bk_meas_status_t meas_status_rsp;
  bk_slot_status_t host_status_rsp;
  logic acq_event_valid;
  logic acq_event_ready;
  bk_event_t acq_event;
  logic meas_event_valid;
  logic meas_event_ready;
  bk_event_t meas_event;
  logic dma_event_valid;
  logic dma_event_ready;
  bk_event_t dma_event;
  logic [31:0] event_drop_count;
  logic [31:0] slip_count;
  logic [31:0] integ_discard_count;
  logic [31:0] acq_job_count;
  logic [31:0] handoff_count;
  logic [31:0] cancel_count;
  logic [31:0] epoch_count;
  logic [31:0] epoch_skip_count;
  logic [31:0] record_count;

  bk_loop #(
      .CFG       (CFG),
      .dump_t    (bk_dump_t),
      .loop_out_t(bk_loop_out_t)
  ) u_loop (
      .clk            (clk),
      .rst_n          (core_rst_n[RESET_LOOP]),
      .job_valid      (loop_job_valid),
      .job_ready      (loop_job_ready),
      .job_dump       (loop_job_dump),
      .job_mode       (loop_job_mode),
      .job_rel_mode   (loop_job_rel_mode),
      .job_pull_in_set(loop_job_pull_in_set),
      .job_track_set  (loop_job_track_set),
      .coef_sets      (coef_sets),
      .out_valid      (loop_out_valid),
      .out_ready      (loop_out_ready),
      .out            (loop_out),
      .wb_valid       (loop_wb_valid),
      .wb_slot        (loop_wb_slot),
      .wb_accept      (loop_wb_accept)
  );

  bk_lock #(
      .CFG        (CFG),
      .ctx_t      (bk_integ_pkg::bk_ctx_t),
      .loop_out_t (bk_loop_out_t),
      .result_t   (bk_integ_pkg::bk_lock_result_t),
      .record_t   (bk_record_t),
      .sec_entry_t(bk_sec_entry_t)
  ) u_lock (
      .clk           (clk),
      .rst_n         (core_rst_n[RESET_LOCK]),
      .ctx_valid     (ctx_valid),
      .ctx           (ctx),
      .loop_valid    (loop_out_valid),
      .loop_ready    (loop_out_ready),
      .loop_out      (loop_out),
      .result_valid  (lock_valid),
      .result_ready  (lock_ready),
      .result        (lock_result),
      .thresholds    (thresholds),
      .sec_table     (sec_table),
      .nav_valid     (nav_valid),
      .nav_ready     (nav_ready),
      .nav_packet    (nav_packet),
      .nav_drop_count(nav_drop_count),
      .parity_count  (lock_parity_count)
  );

  bk_integ #(
      .CFG          (CFG),
      .dump_t       (bk_dump_t),
      .loop_out_t   (bk_loop_out_t),
      .update_t     (bk_update_t),
      .event_t      (bk_event_t),
      .commit_t     (bk_commit_t),
      .meas_status_t(bk_meas_status_t),
      .slot_status_t(bk_slot_status_t),
      .reacq_t      (bk_reacq_t),
      .ctx_t        (bk_integ_pkg::bk_ctx_t),
      .result_t     (bk_integ_pkg::bk_lock_result_t)
  ) u_integ (
      .clk                        (clk),
      .rst_n                      (core_rst_n[RESET_INTEG]),
      .sample_index               (frame.index),
      .dump_valid                 (dump_valid),
      .dump_ready                 (dump_ready),
      .dump                       (dump),
      .loop_job_valid             (loop_job_valid),
      .loop_job_ready             (loop_job_ready),
      .loop_job_dump              (loop_job_dump),
      .loop_job_mode              (loop_job_mode),
      .loop_job_rel_mode          (loop_job_rel_mode),
      .loop_job_pull_in_set       (loop_job_pull_in_set),
      .loop_job_track_set         (loop_job_track_set),
      .ctx_valid                  (ctx_valid),
      .ctx                        (ctx),
      .lock_valid                 (lock_valid),
      .lock_ready                 (lock_ready),
      .lock_result                (lock_result),
      .loop_wb_valid              (loop_wb_valid),
      .loop_wb_slot               (loop_wb_slot),
      .loop_wb_accept             (loop_wb_accept),
      .update_valid               (update_valid),
      .update_ready               (update_ready),
      .update                     (update),
      .corr_status_slot           (corr_status_slot),
      .corr_status_role           (status_role),
      .corr_status_generation     (status_generation),
      .corr_status_config_pending (status_config_pending),
      .corr_status_restart_pending(status_restart_pending),
      .state_error_valid          (state_error_valid),
      .state_error_slot           (state_error_slot),
      .commit_taken               (commit_written_valid),
      .commit                     (commit_written),
      .reacq_valid                (reacq_valid),
      .reacq_ready                (reacq_ready),
      .reacq                      (reacq),
      .reacq_delay                (reacq_delay),
      .lost_map                   (lost_map),
      .epoch_taken                (epoch_taken),
      .epoch_last                 (epoch_last),
      .band_valid                 (band_valid),
      .band_ready                 (band_ready),
      .band_slot                  (band_slot),
      .band_phase                 (band_phase),
      .band_end                   (band_end),
      .verdict_valid              (verdict_valid),
      .verdict_slip               (verdict_slip),
      .meas_status_req_valid      (meas_status_req_valid),
      .meas_status_req_ready      (meas_status_req_ready),
      .meas_status_req_slot       (meas_status_req_slot),
      .meas_status_rsp_valid      (meas_status_rsp_valid),
      .meas_status_rsp            (meas_status_rsp),
      .band_ratio                 (band_ratio),
      .partner_enable             (partner_enable),
      .partner_pair               (partner_pair),
      .thresholds                 (thresholds),
      .host_status_req_valid      (status_req_valid),
      .host_status_req_slot       (status_req_slot),
      .host_status_rsp_valid      (status_rsp_valid),
      .host_status_rsp            (host_status_rsp),
      .fe_underflow               (underflow_pulse),
      .fe_overflow                (overflow_pulse),
      .fe_event_valid             (fe_event_valid),
      .fe_event_ready             (fe_event_ready),
      .fe_event                   (fe_event),
      .corr_event_valid           (corr_event_valid),
      .corr_event_ready           (corr_event_ready),
      .corr_event                 (corr_event),
      .acq_event_valid            (acq_event_valid),
      .acq_event_ready            (acq_event_ready),
      .acq_event                  (acq_event),
      .meas_event_valid           (meas_event_valid),
      .meas_event_ready           (meas_event_ready),
      .meas_event                 (meas_event),
      .dma_event_valid            (dma_event_valid),
      .dma_event_ready            (dma_event_ready),
      .dma_event                  (dma_event),
      .event_valid                (event_valid),
      .event_head                 (event_head),
      .event_pop                  (event_pop),
      .event_pushed               (event_pushed),
      .event_dropped              (event_dropped),
      .event_drop_count           (event_drop_count),
      .slip_count                 (slip_count),
      .parity_count               (integ_parity_count),
      .discard_count              (integ_discard_count)
  );

  assign status_rsp = SLOT_STATUS_W'(host_status_rsp);

  // Unit counters, in the order of the counter registers
  always_comb begin
    unit_counters = '0;
    unit_counters[0] = 32'(overrun_count);
    unit_counters[1] = 32'(late_count);
    unit_counters[2] = epoch_skip_count;
    unit_counters[3] = event_drop_count;
    unit_counters[4] = slip_count;
    unit_counters[5] = parity_total;
    unit_counters[6] = 32'(code_parity_count);
    unit_counters[7] = handoff_count;
    unit_counters[8] = cancel_count;
    unit_counters[9] = acq_job_count;
    unit_counters[10] = epoch_count;
    unit_counters[11] = record_count;
  end

  // Measurement epochs and records
  logic meas_record_valid;
  logic meas_record_ready;
  bk_record_t meas_record;

  bk_meas #(
      .CFG       (CFG),
      .snapshot_t(bk_snapshot_t),
      .record_t  (bk_record_t),
      .status_t  (bk_meas_status_t),
      .event_t   (bk_event_t)
  ) u_meas (
      .clk             (clk),
      .rst_n           (core_rst_n[RESET_MEAS]),
      .frame_start     (frame_start),
      .frame_cycle     (frame_cycle),
      .sample_index    (frame.index),
      .epoch_next      (epoch_next),
      .epoch_period    (epoch_period),
      .epoch_enable    (epoch_enable),
      .epoch_last      (epoch_last),
      .epoch_taken     (epoch_taken),
      .epoch_skipped   (epoch_skipped),
      .epoch_arm       (epoch_arm),
      .epoch_index     (epoch_index),
      .snapshot_valid  (snapshot_valid),
      .snapshot        (snapshot),
      .status_req_valid(meas_status_req_valid),
      .status_req_ready(meas_status_req_ready),
      .status_req_slot (meas_status_req_slot),
      .status_rsp_valid(meas_status_rsp_valid),
      .status_rsp      (meas_status_rsp),
      .band_valid      (band_valid),
      .band_ready      (band_ready),
      .band_slot       (band_slot),
      .band_phase      (band_phase),
      .band_end        (band_end),
      .verdict_valid   (verdict_valid),
      .verdict_slip    (verdict_slip),
      .record_valid    (meas_record_valid),
      .record_ready    (meas_record_ready),
      .record          (meas_record),
      .event_valid     (meas_event_valid),
      .event_ready     (meas_event_ready),
      .event_out       (meas_event),
      .epoch_count     (epoch_count),
      .epoch_skip_count(epoch_skip_count),
      .record_count    (record_count)
  );

  // DMA engine: ring 0 records, ring 1 navigation symbols, ring 2 acquisition results
  logic acq_record_valid;
  logic acq_record_ready;
  bk_record_t acq_record;

  bk_host_dma #(
      .record_t(bk_record_t),
      .event_t (bk_event_t)
  ) u_dma (
      .clk             (clk),
      .rst_n           (core_rst_n[RESET_DMA]),
      .sample_index    (frame.index),
      .record_valid    ({acq_record_valid, nav_valid, meas_record_valid}),
      .record_ready    ({acq_record_ready, nav_ready, meas_record_ready}),
      .record          ({acq_record, nav_packet, meas_record}),
      .ring_base       (ring_base),
      .ring_size       (ring_size),
      .ring_read_index (ring_read_index),
      .ring_enable     (ring_enable),
      .ring_error_clear(ring_error_clear),
      .ring_write_index(ring_write_index),
      .ring_error      (ring_error),
      .ring_drop_count (ring_drop_count),
      .ring_advanced   (ring_advanced),
      .ring_dropped    (ring_dropped),
      .dma_awcache     (dma_awcache),
      .dma_awprot      (dma_awprot),
      .dma_outstanding (dma_outstanding),
      .event_valid     (dma_event_valid),
      .event_ready     (dma_event_ready),
      .event_out       (dma_event),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready)
  );

  // Acquisition: capture and replay, the PE chain and the job queue
  logic capture_req_valid;
  logic capture_req_ready;
  logic [1:0] capture_req_stream;
  logic [2:0] capture_req_shift;
  logic [16:0] capture_req_length;
  logic [CARR_FREQ_W-1:0] capture_req_freq;
  logic capture_done;
  logic [SAMPLE_INDEX_W-1:0] capture_index;
  logic segment_valid;
  logic segment_ready;
  logic [bk_acq_pkg::CAPTURE_ADDR_W-1:0] segment_start;
  logic [bk_acq_pkg::LENGTH_W-1:0] segment_length;
  logic [CARR_FREQ_W-1:0] segment_freq;
  logic [bk_acq_pkg::MIN_CYCLES_W-1:0] segment_min_cycles;
  logic replay_valid;
  logic replay_first;
  bk_iq_t replay_sample;
  logic snap_busy;
  logic search_valid;
  logic search_ready;
  bk_acq_job_t search_job;
  logic [bk_acq_pkg::LENGTH_W-1:0] search_coherent;
  logic [bk_acq_pkg::LENGTH_W-1:0] search_total;
  logic search_cyclic;
  logic search_busy;
  logic bin_valid;
  logic bin_last;
  bk_acq_bin_t bin_result;

  bk_snap #(
      .frame_t(bk_frame_t),
      .iq_t   (bk_iq_t)
  ) u_snap (
      .clk               (clk),
      .rst_n             (core_rst_n[RESET_SNAP]),
      .frame_start       (frame_start),
      .frame             (lane_frame),
      .capture_req_valid (capture_req_valid),
      .capture_req_ready (capture_req_ready),
      .capture_req_stream(capture_req_stream),
      .capture_req_shift (capture_req_shift),
      .capture_req_length(capture_req_length),
      .capture_req_freq  (capture_req_freq),
      .capture_done      (capture_done),
      .capture_index     (capture_index),
      .segment_valid     (segment_valid),
      .segment_ready     (segment_ready),
      .segment_start     (segment_start),
      .segment_length    (segment_length),
      .segment_freq      (segment_freq),
      .segment_min_cycles(segment_min_cycles),
      .replay_valid      (replay_valid),
      .replay_first      (replay_first),
      .replay_start      (acq_code_restart),
      .replay_sample     (replay_sample),
      .busy              (snap_busy)
  );

  bk_acq #(
      .CFG      (CFG),
      .acq_job_t(bk_acq_job_t),
      .acq_bin_t(bk_acq_bin_t),
      .iq_t     (bk_iq_t)
  ) u_acq (
      .clk               (clk),
      .rst_n             (core_rst_n[RESET_ACQ]),
      .search_valid      (search_valid),
      .search_ready      (search_ready),
      .search_job        (search_job),
      .search_coherent   (search_coherent),
      .search_total      (search_total),
      .search_cyclic     (search_cyclic),
      .busy              (search_busy),
      .segment_valid     (segment_valid),
      .segment_ready     (segment_ready),
      .segment_start     (segment_start),
      .segment_length    (segment_length),
      .segment_freq      (segment_freq),
      .segment_min_cycles(segment_min_cycles),
      .replay_valid      (replay_valid),
      .replay_first      (replay_first),
      .replay_sample     (replay_sample),
      .acq_copy_start    (acq_copy_start),
      .acq_copy_lane     (acq_copy_lane),
      .acq_copy_code     (acq_copy_code),
      .acq_copy_busy     (acq_copy_busy),
      .acq_copy_error    (acq_copy_error),
      .acq_code_src      (acq_code_src),
      .acq_code_index    (acq_code_index),
      .acq_code_length   (acq_code_length),
      .acq_lfsr1_init    (acq_lfsr1_init),
      .acq_lfsr2_init    (acq_lfsr2_init),
      .acq_code_advance  (acq_code_advance),
      .acq_code_chip     (acq_code_chip),
      .bin_valid         (bin_valid),
      .bin_last          (bin_last),
      .bin_result        (bin_result),
      .result_req_valid  (result_req_valid),
      .result_req_bin    (result_req_bin),
      .result_rsp_valid  (result_rsp_valid),
      .result_rsp        (result_rsp)
  );

  bk_acqq #(
      .CFG      (CFG),
      .acq_job_t(bk_acq_job_t),
      .acq_bin_t(bk_acq_bin_t),
      .commit_t (bk_commit_t),
      .restart_t(bk_restart_t),
      .reacq_t  (bk_reacq_t),
      .event_t  (bk_event_t),
      .record_t (bk_record_t)
  ) u_acqq (
      .clk                       (clk),
      .rst_n                     (core_rst_n[RESET_ACQQ]),
      .sample_index              (frame.index),
      .job_valid                 (job_valid),
      .job_ready                 (job_ready),
      .job                       (job),
      .job_queue_level           (job_queue_level),
      .job_queue_full            (job_queue_full),
      .acq_busy                  (acq_busy),
      .capture_valid             (capture_valid),
      .capture_reacq             (capture_reacq),
      .capture_stream            (capture_stream),
      .reacq_valid               (reacq_valid),
      .reacq_ready               (reacq_ready),
      .reacq                     (reacq),
      .lost_map                  (lost_map),
      .reacq_settings            (reacq_settings),
      .commit_taken              (commit_written_valid),
      .commit                    (commit_written),
      .restart_written_valid     (restart_written_valid),
      .restart_written_slot      (restart_written_slot),
      .restart_written_pair      (restart_written_pair),
      .restart_written_generation(restart_written_generation),
      .setback_valid             (setback_valid),
      .setback_slot              (setback_slot),
      .setback_generation        (setback_generation),
      .restart_valid             (restart_valid),
      .restart_ready             (restart_ready),
      .restart                   (restart),
      .restart_hold              (restart_hold),
      .event_valid               (acq_event_valid),
      .event_ready               (acq_event_ready),
      .event_out                 (acq_event),
      .record_valid              (acq_record_valid),
      .record_ready              (acq_record_ready),
      .record                    (acq_record),
      .acq_done                  (acq_done),
      .job_count                 (acq_job_count),
      .handoff_count             (handoff_count),
      .cancel_count              (cancel_count),
      .capture_req_valid         (capture_req_valid),
      .capture_req_ready         (capture_req_ready),
      .capture_req_stream        (capture_req_stream),
      .capture_req_shift         (capture_req_shift),
      .capture_req_length        (capture_req_length),
      .capture_req_freq          (capture_req_freq),
      .capture_done              (capture_done),
      .capture_index             (capture_index),
      .search_valid              (search_valid),
      .search_ready              (search_ready),
      .search_job                (search_job),
      .search_coherent           (search_coherent),
      .search_total              (search_total),
      .search_cyclic             (search_cyclic),
      .bin_valid                 (bin_valid),
      .bin_last                  (bin_last),
      .bin_result                (bin_result)
  );

  // Unit outputs that no register reads yet
  logic unused_until_units;
  assign unused_until_units = ^{
    state_error_table, discard_count, corr_event_drop_count, nav_drop_count, integ_discard_count,
    snap_busy, search_busy
  };


endmodule
