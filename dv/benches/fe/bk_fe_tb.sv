// Unit testbench wrapper for bk_fe with the frame and the event split into plain ports

module bk_fe_tb #(
    parameter int unsigned FRAME_CYCLES = 16
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  fe_clk,
    input  logic                                                  fe_rst_n,
    input  logic                                                  fe_valid,
    input  logic [bk_pkg::NUM_STREAMS*$bits(bk_pkg::bk_iq_t)-1:0] fe_data,
    input  logic [                                           3:0] dc_shift,
    input  logic [                                          31:0] blank_threshold,
    input  logic [                                          31:0] blank_hold,
    input  logic [                                          23:0] window_length,
    input  logic                                                  window_restart,
    input  logic                                                  gap_event_off,
    input  logic                                                  blank_event_off,
    input  logic [                                           6:0] hist_read_bin,
    input  logic                                                  event_ready,
    output logic                                                  frame_start,
    output logic [                     bk_pkg::FRAME_CYCLE_W-1:0] frame_cycle,
    output logic [                    bk_pkg::SAMPLE_INDEX_W-1:0] frame_index,
    output logic                                                  frame_blank,
    output logic                                                  frame_blanked,
    output logic [bk_pkg::NUM_STREAMS*$bits(bk_pkg::bk_iq_t)-1:0] frame_stream,
    output logic                                                  underflow_pulse,
    output logic                                                  overflow_pulse,
    output logic                                                  gap_pulse,
    output logic                                                  blank_pulse,
    output logic                                                  stuck_pulse,
    output logic                                                  window_pulse,
    output logic [                                          31:0] underflow_count,
    output logic [                                          31:0] overflow_count,
    output logic [                                          31:0] gap_count,
    output logic [                                         127:0] blank_count,
    output logic [                                          31:0] gap_run_count,
    output logic [                                          31:0] blank_run_count,
    output logic                                                  primed,
    output logic [                                          23:0] hist_read_data,
    output logic [                                          15:0] window_sequence,
    output logic                                                  window_valid,
    output logic [                    bk_pkg::SAMPLE_INDEX_W-1:0] window_end,
    output logic [                                          31:0] stuck_status,
    output logic [                                          31:0] stuck_level,
    output logic                                                  event_valid,
    output logic [                                           3:0] event_kind,
    output logic [                    bk_pkg::EVENT_DETAIL_W-1:0] event_detail,
    output logic [                    bk_pkg::SAMPLE_INDEX_W-1:0] event_index
);

  localparam bk_pkg::bk_cfg_t CFG = FRAME_CYCLES == bk_pkg::BK_CFG_PRODUCT.frame_cycles ?
      bk_pkg::BK_CFG_PRODUCT : bk_pkg::BK_CFG_TEST;

  bk_pkg::bk_frame_t frame;
  // The lanes' copy of the frame; the enable is tied on here, so it equals frame
  bk_pkg::bk_frame_t lane_frame;
  bk_pkg::bk_event_t fe_event;

  bk_fe #(
      .CFG    (CFG),
      .event_t(bk_pkg::bk_event_t)
  ) u_fe (
      .clk            (clk),
      .rst_n          (rst_n),
      .fe_clk         (fe_clk),
      .fe_rst_n       (fe_rst_n),
      .fe_valid       (fe_valid),
      .fe_data        (fe_data),
      .dc_shift       (dc_shift),
      .core_enable    (1'b1),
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
      .event_valid    (event_valid),
      .event_ready    (event_ready),
      .fe_event       (fe_event),
      .primed         (primed)
  );

  assign frame_index   = frame.index;
  assign frame_blank   = frame.blank;
  assign frame_blanked = frame.blanked;
  assign frame_stream  = frame.stream;
  assign event_kind    = fe_event.kind;
  assign event_detail  = fe_event.detail;
  assign event_index   = fe_event.index;

`ifndef SYNTHESIS
  initial begin
    if (FRAME_CYCLES != CFG.frame_cycles) begin
      $error("bk_fe_tb: no build has %0d frame cycles", FRAME_CYCLES);
    end
  end
`endif

endmodule
