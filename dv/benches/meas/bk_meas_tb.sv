// Bench top of bk_meas: a frame timer like the ingress one, and the unit at the chosen size
module bk_meas_tb
  import bk_pkg::*;
#(
    parameter int unsigned SLOTS_PER_LANE = 4,
    localparam bk_cfg_t CFG = SLOTS_PER_LANE == 4 ? BK_CFG_TEST : BK_CFG_PRODUCT,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned SLOTS = LANES * SLOTS_PER_LANE
) (
    input logic clk,
    input logic rst_n,

    input logic                      index_load,
    input logic [SAMPLE_INDEX_W-1:0] index_value,

    output logic                      frame_start,
    output logic [ FRAME_CYCLE_W-1:0] frame_cycle,
    output logic [SAMPLE_INDEX_W-1:0] sample_index,

    input  logic [SAMPLE_INDEX_W-1:0] epoch_next,
    input  logic [              31:0] epoch_period,
    input  logic                      epoch_enable,
    output logic [SAMPLE_INDEX_W-1:0] epoch_last,
    output logic                      epoch_taken,
    output logic                      epoch_skipped,

    output logic                              epoch_arm,
    output logic         [SAMPLE_INDEX_W-1:0] epoch_index,
    input  logic         [         LANES-1:0] snapshot_valid,
    input  bk_snapshot_t [         LANES-1:0] snapshot,

    output logic                         status_req_valid,
    input  logic                         status_req_ready,
    output logic            [SLOT_W-1:0] status_req_slot,
    input  logic                         status_rsp_valid,
    input  bk_meas_status_t              status_rsp,

    output logic                          band_valid,
    input  logic                          band_ready,
    output logic        [     SLOT_W-1:0] band_slot,
    output logic signed [REL_PHASE_W-1:0] band_phase,
    output logic                          band_end,
    input  logic                          verdict_valid,
    input  logic        [      SLOTS-1:0] verdict_slip,

    output logic       record_valid,
    input  logic       record_ready,
    output bk_record_t record,

    output logic      event_valid,
    input  logic      event_ready,
    output bk_event_t event_out,

    output logic [31:0] epoch_count,
    output logic [31:0] epoch_skip_count,
    output logic [31:0] record_count
);

  localparam logic [FRAME_CYCLE_W-1:0] LAST_CYCLE = FRAME_CYCLE_W'(CFG.frame_cycles - 1);

  // Frame timer: index 0 in the first frame after reset, one step per frame
  logic load_pending;
  logic [SAMPLE_INDEX_W-1:0] load_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cycle  <= '0;
      sample_index <= '0;
      load_pending <= 1'b0;
      load_value   <= '0;
    end else begin
      if (index_load) begin
        load_pending <= 1'b1;
        load_value   <= index_value;
      end
      if (frame_cycle == LAST_CYCLE) begin
        frame_cycle <= '0;
        if (load_pending) begin
          sample_index <= load_value;
          load_pending <= 1'b0;
        end else begin
          sample_index <= sample_index + 1'b1;
        end
      end else begin
        frame_cycle <= frame_cycle + 1'b1;
      end
    end
  end

  assign frame_start = frame_cycle == '0;

  bk_meas #(
      .CFG       (CFG),
      .snapshot_t(bk_snapshot_t),
      .record_t  (bk_record_t),
      .status_t  (bk_meas_status_t),
      .event_t   (bk_event_t)
  ) u_meas (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_start     (frame_start),
      .frame_cycle     (frame_cycle),
      .sample_index    (sample_index),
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
      .status_req_valid(status_req_valid),
      .status_req_ready(status_req_ready),
      .status_req_slot (status_req_slot),
      .status_rsp_valid(status_rsp_valid),
      .status_rsp      (status_rsp),
      .band_valid      (band_valid),
      .band_ready      (band_ready),
      .band_slot       (band_slot),
      .band_phase      (band_phase),
      .band_end        (band_end),
      .verdict_valid   (verdict_valid),
      .verdict_slip    (verdict_slip),
      .record_valid    (record_valid),
      .record_ready    (record_ready),
      .record          (record),
      .event_valid     (event_valid),
      .event_ready     (event_ready),
      .event_out       (event_out),
      .epoch_count     (epoch_count),
      .epoch_skip_count(epoch_skip_count),
      .record_count    (record_count)
  );

endmodule
