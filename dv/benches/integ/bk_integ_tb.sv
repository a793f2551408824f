// Bench top of the lock detector and integrity manager, joined as in the dump chain
module bk_integ_tb
  import bk_pkg::*;
#(
    parameter int unsigned SLOTS_PER_LANE = 28,
    localparam bk_cfg_t CFG = SLOTS_PER_LANE == 4 ? BK_CFG_TEST : BK_CFG_PRODUCT,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned SLOTS = LANES * SLOTS_PER_LANE,
    localparam int unsigned PARTNERS = 56,
    localparam int unsigned FLAG_W = 23
) (
    input logic clk,
    input logic rst_n,

    input logic [SAMPLE_INDEX_W-1:0] sample_index,

    // Chain
    input  logic                      dump_valid,
    input  bk_dump_t                  dump,
    output bk_dump_t                  loop_job_dump,
    output logic     [           1:0] loop_job_mode,
    output logic     [           1:0] loop_job_rel_mode,
    output logic     [COEF_SET_W-1:0] loop_job_pull_in_set,
    output logic     [COEF_SET_W-1:0] loop_job_track_set,
    input  logic                      loop_job_ready,

    input logic         loop_valid,
    input bk_loop_out_t loop_out,

    output logic       [SLOT_W-1:0] loop_wb_slot,
    input  logic                    update_ready,
    output bk_update_t              update,

    // Correlator status port, answered from tables the testbench writes
    input logic [SLOTS-1:0][1:0] corr_role_table,
    input logic [SLOTS-1:0][GEN_W-1:0] corr_generation_table,
    input logic [SLOTS-1:0] corr_config_pending_table,
    input logic [SLOTS-1:0] corr_restart_pending_table,
    output logic [SLOT_W-1:0] corr_status_slot,

    input logic       [LANES-1:0]             state_error_valid,
    input logic       [LANES-1:0][SLOT_W-1:0] state_error_slot,
    input logic                               commit_taken,
    input bk_commit_t                         commit,

    // Reacquisition
    input  logic                  reacq_ready,
    output bk_reacq_t             reacq,
    input  logic      [     31:0] reacq_delay,
    output logic      [SLOTS-1:0] lost_map,

    // Measurement
    input logic                      epoch_taken,
    input logic [SAMPLE_INDEX_W-1:0] epoch_last,

    input  logic                          band_valid,
    input  logic        [     SLOT_W-1:0] band_slot,
    input  logic signed [REL_PHASE_W-1:0] band_phase,
    input  logic                          band_end,
    output logic        [      SLOTS-1:0] verdict_slip,

    input  logic                         meas_status_req_valid,
    input  logic            [SLOT_W-1:0] meas_status_req_slot,
    output bk_meas_status_t              meas_status_rsp,

    input logic [        31:0]      band_ratio,
    input logic [PARTNERS-1:0]      partner_enable,
    input logic [PARTNERS-1:0][5:0] partner_pair,

    // Host
    input logic          [NUM_THRESHOLD_WORDS-1:0][31:0] thresholds,
    input bk_sec_entry_t [    NUM_SEC_ENTRIES-1:0]       sec_table,

    input  logic                         host_status_req_valid,
    input  logic            [SLOT_W-1:0] host_status_req_slot,
    output bk_slot_status_t              host_status_rsp,

    // Events
    input  logic      fe_underflow,
    input  logic      fe_overflow,
    input  logic      corr_event_valid,
    input  bk_event_t corr_event,
    input  logic      acq_event_valid,
    input  bk_event_t acq_event,
    input  logic      meas_event_valid,
    input  bk_event_t meas_event,
    input  logic      dma_event_valid,
    input  bk_event_t dma_event,
    output bk_event_t event_head,
    input  logic      event_pop,

    // Navigation packets
    input  logic       nav_ready,
    output bk_record_t nav_packet,

    // Counters
    output logic [31:0] event_drop_count,
    output logic [31:0] slip_count,
    output logic [31:0] parity_count,
    output logic [31:0] discard_count,
    output logic [31:0] nav_drop_count,
    output logic [31:0] lock_parity_count,

    // Every one-bit output, so the testbench reads them in one access
    output logic [FLAG_W-1:0] flags
);

  bk_integ_pkg::bk_ctx_t ctx;
  bk_integ_pkg::bk_lock_result_t lock_result;
  bk_loop_mode_e job_mode;
  bk_loop_mode_e job_rel_mode;
  bk_role_e status_role;

  logic dump_ready;
  logic loop_job_valid;
  logic loop_ready;
  logic loop_wb_valid;
  logic loop_wb_accept;
  logic update_valid;
  logic reacq_valid;
  logic band_ready;
  logic verdict_valid;
  logic meas_status_req_ready;
  logic meas_status_rsp_valid;
  logic host_status_rsp_valid;
  logic corr_event_ready;
  logic acq_event_ready;
  logic meas_event_ready;
  logic dma_event_ready;
  logic event_valid;
  logic event_pushed;
  logic event_dropped;
  logic nav_valid;
  logic ctx_valid;
  logic lock_valid;
  logic lock_ready;

  logic [GEN_W-1:0] status_generation;
  logic status_config_pending;
  logic status_restart_pending;

  assign loop_job_mode = job_mode;
  assign loop_job_rel_mode = job_rel_mode;

  // Status port of bk_corr, one cycle after the slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_role <= ROLE_OFF;
      status_generation <= '0;
      status_config_pending <= 1'b0;
      status_restart_pending <= 1'b0;
    end else begin
      status_role <= bk_role_e'(corr_role_table[corr_status_slot]);
      status_generation <= corr_generation_table[corr_status_slot];
      status_config_pending <= corr_config_pending_table[corr_status_slot];
      status_restart_pending <= corr_restart_pending_table[corr_status_slot];
    end
  end

  bk_lock #(
      .CFG(CFG)
  ) u_lock (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .loop_valid(loop_valid),
      .loop_ready(loop_ready),
      .loop_out(loop_out),
      .result_valid(lock_valid),
      .result_ready(lock_ready),
      .result(lock_result),
      .thresholds(thresholds),
      .sec_table(sec_table),
      .nav_valid(nav_valid),
      .nav_ready(nav_ready),
      .nav_packet(nav_packet),
      .nav_drop_count(nav_drop_count),
      .parity_count(lock_parity_count)
  );

  bk_integ #(
      .CFG(CFG)
  ) u_integ (
      .clk(clk),
      .rst_n(rst_n),
      .sample_index(sample_index),
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .dump(dump),
      .loop_job_valid(loop_job_valid),
      .loop_job_ready(loop_job_ready),
      .loop_job_dump(loop_job_dump),
      .loop_job_mode(job_mode),
      .loop_job_rel_mode(job_rel_mode),
      .loop_job_pull_in_set(loop_job_pull_in_set),
      .loop_job_track_set(loop_job_track_set),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .lock_valid(lock_valid),
      .lock_ready(lock_ready),
      .lock_result(lock_result),
      .loop_wb_valid(loop_wb_valid),
      .loop_wb_slot(loop_wb_slot),
      .loop_wb_accept(loop_wb_accept),
      .update_valid(update_valid),
      .update_ready(update_ready),
      .update(update),
      .corr_status_slot(corr_status_slot),
      .corr_status_role(status_role),
      .corr_status_generation(status_generation),
      .corr_status_config_pending(status_config_pending),
      .corr_status_restart_pending(status_restart_pending),
      .state_error_valid(state_error_valid),
      .state_error_slot(state_error_slot),
      .commit_taken(commit_taken),
      .commit(commit),
      .reacq_valid(reacq_valid),
      .reacq_ready(reacq_ready),
      .reacq(reacq),
      .reacq_delay(reacq_delay),
      .lost_map(lost_map),
      .epoch_taken(epoch_taken),
      .epoch_last(epoch_last),
      .band_valid(band_valid),
      .band_ready(band_ready),
      .band_slot(band_slot),
      .band_phase(band_phase),
      .band_end(band_end),
      .verdict_valid(verdict_valid),
      .verdict_slip(verdict_slip),
      .meas_status_req_valid(meas_status_req_valid),
      .meas_status_req_ready(meas_status_req_ready),
      .meas_status_req_slot(meas_status_req_slot),
      .meas_status_rsp_valid(meas_status_rsp_valid),
      .meas_status_rsp(meas_status_rsp),
      .band_ratio(band_ratio),
      .partner_enable(partner_enable),
      .partner_pair(partner_pair),
      .thresholds(thresholds),
      .host_status_req_valid(host_status_req_valid),
      .host_status_req_slot(host_status_req_slot),
      .host_status_rsp_valid(host_status_rsp_valid),
      .host_status_rsp(host_status_rsp),
      .fe_underflow(fe_underflow),
      .fe_overflow(fe_overflow),
      .fe_event_valid(1'b0),
      .fe_event_ready(),
      .fe_event('0),
      .corr_event_valid(corr_event_valid),
      .corr_event_ready(corr_event_ready),
      .corr_event(corr_event),
      .acq_event_valid(acq_event_valid),
      .acq_event_ready(acq_event_ready),
      .acq_event(acq_event),
      .meas_event_valid(meas_event_valid),
      .meas_event_ready(meas_event_ready),
      .meas_event(meas_event),
      .dma_event_valid(dma_event_valid),
      .dma_event_ready(dma_event_ready),
      .dma_event(dma_event),
      .event_valid(event_valid),
      .event_head(event_head),
      .event_pop(event_pop),
      .event_pushed(event_pushed),
      .event_dropped(event_dropped),
      .event_drop_count(event_drop_count),
      .slip_count(slip_count),
      .parity_count(parity_count),
      .discard_count(discard_count)
  );

  assign flags = {
    loop_wb_accept,
    lock_ready,
    lock_valid,
    ctx_valid,
    nav_valid,
    event_dropped,
    event_pushed,
    event_valid,
    dma_event_ready,
    meas_event_ready,
    acq_event_ready,
    corr_event_ready,
    host_status_rsp_valid,
    meas_status_rsp_valid,
    meas_status_req_ready,
    verdict_valid,
    band_ready,
    reacq_valid,
    update_valid,
    loop_wb_valid,
    loop_ready,
    loop_job_valid,
    dump_ready
  };

endmodule
