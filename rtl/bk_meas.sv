// Measurement unit with epoch timing, snapshot buffer and record building
//
// At each epoch the lanes stream every slot's state into one snapshot bank per lane, and a role map
// in flops notes which slots are active and which are slaves. Once the sample index has passed the
// epoch by 256, the record builder sends the slaves' relative phases to the between-band check and
// then builds one record per active slot, in slot order, toward the measurement ring. An epoch that
// arrives while records of the previous one are still pending is skipped, counted and reported.
module bk_meas
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type snapshot_t = bk_snapshot_t,
    parameter type record_t = bk_record_t,
    parameter type status_t = bk_meas_status_t,
    parameter type event_t = bk_event_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned SLOTS_PER_LANE = CFG.slots_per_lane,
    localparam int unsigned SLOTS = LANES * SLOTS_PER_LANE
) (
    input logic clk,
    input logic rst_n,

    input logic                      frame_start,
    input logic [ FRAME_CYCLE_W-1:0] frame_cycle,
    input logic [SAMPLE_INDEX_W-1:0] sample_index,

    input  logic [SAMPLE_INDEX_W-1:0] epoch_next,
    input  logic [              31:0] epoch_period,
    input  logic                      epoch_enable,
    output logic [SAMPLE_INDEX_W-1:0] epoch_last,
    output logic                      epoch_taken,
    output logic                      epoch_skipped,

    output logic                           epoch_arm,
    output logic      [SAMPLE_INDEX_W-1:0] epoch_index,
    input  logic      [         LANES-1:0] snapshot_valid,
    input  snapshot_t [         LANES-1:0] snapshot,

    output logic                 status_req_valid,
    input  logic                 status_req_ready,
    output logic    [SLOT_W-1:0] status_req_slot,
    input  logic                 status_rsp_valid,
    input  status_t              status_rsp,

    output logic                          band_valid,
    input  logic                          band_ready,
    output logic        [     SLOT_W-1:0] band_slot,
    output logic signed [REL_PHASE_W-1:0] band_phase,
    output logic                          band_end,
    input  logic                          verdict_valid,
    input  logic        [      SLOTS-1:0] verdict_slip,

    output logic    record_valid,
    input  logic    record_ready,
    output record_t record,

    output logic   event_valid,
    input  logic   event_ready,
    output event_t event_out,

    output logic [31:0] epoch_count,
    output logic [31:0] epoch_skip_count,
    output logic [31:0] record_count
);

  // Registered reset stage
  logic unit_rst_n;

  bk_reset_stage u_reset_stage (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(unit_rst_n)
  );

  localparam int unsigned OFFSET_W = SLOTS_PER_LANE > 1 ? $clog2(SLOTS_PER_LANE) : 1;
  localparam int unsigned FIELDS_W = $bits(snapshot_t) - SLOT_W;

  // A bank word keeps the slot's offset in its lane instead of the slot number. The slot is the top
  // field of the snapshot, and the word then fits five register-file macros instead of six.
  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    logic [FIELDS_W-1:0] fields;
  } bank_word_t;

  logic pending;
  logic building;
  logic build_start;
  logic record_built;
  logic [SAMPLE_INDEX_W-1:0] epoch_sample;
  event_t skip_event;

  logic [SLOTS-1:0] active_map;
  logic [SLOTS-1:0] slave_map;
  logic snap_read;
  logic [LANE_W-1:0] snap_lane;
  logic [LANE_W-1:0] snap_lane_q;
  logic [OFFSET_W-1:0] snap_offset;
  bank_word_t [LANES-1:0] bank_data;
  bank_word_t [LANES-1:0] bank_write;
  bank_word_t bank_read;
  snapshot_t snap_data;
  logic [LANES-1:0][OFFSET_W-1:0] write_offset;
  logic [LANES-1:0] write_valid;
  snapshot_t [LANES-1:0] write_snapshot;

  // Epoch timing
  bk_meas_epoch #(
      .CFG(CFG)
  ) u_epoch (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .frame_start (frame_start),
      .frame_cycle (frame_cycle),
      .sample_index(sample_index),
      .epoch_next  (epoch_next),
      .epoch_period(epoch_period),
      .epoch_enable(epoch_enable),
      .pending     (pending),
      .epoch_arm   (epoch_arm),
      .epoch_index (epoch_index),
      .taken       (epoch_taken),
      .skipped     (epoch_skipped),
      .epoch_sample(epoch_sample),
      .epoch_last  (epoch_last),
      .build_start (build_start)
  );

  // Snapshot write stage
  // Snapshots are registered before they reach the banks. Fed straight from the ports, the macro
  // data pins needed long hold buffer chains behind the clock tree, and the records are built
  // 256 samples after the epoch, so the extra cycle costs nothing.
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      write_valid <= '0;
    end else begin
      write_valid <= snapshot_valid;
    end
  end

  always_ff @(posedge clk) begin
    write_snapshot <= snapshot;
  end

  // Snapshot banks and role map
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign write_offset[l] = OFFSET_W'(write_snapshot[l].slot - SLOT_W'(l * SLOTS_PER_LANE));
    assign bank_write[l].offset = write_offset[l];
    assign bank_write[l].fields = write_snapshot[l][FIELDS_W-1:0];

    bk_ram_1r1w #(
        .WIDTH($bits(bank_word_t)),
        .DEPTH(SLOTS_PER_LANE)
    ) u_bank (
        .clk  (clk),
        .rst_n(unit_rst_n),
        .re   (snap_read && snap_lane == LANE_W'(l)),
        .raddr(snap_offset),
        .rdata(bank_data[l]),
        .we   (write_valid[l]),
        .waddr(write_offset[l]),
        .wdata(bank_write[l])
    );

    for (genvar o = 0; o < SLOTS_PER_LANE; o++) begin : g_slot
      always_ff @(posedge clk or negedge unit_rst_n) begin
        if (!unit_rst_n) begin
          active_map[l*SLOTS_PER_LANE+o] <= 1'b0;
          slave_map[l*SLOTS_PER_LANE+o]  <= 1'b0;
        end else if (write_valid[l] && write_offset[l] == OFFSET_W'(o)) begin
          active_map[l*SLOTS_PER_LANE+o] <= write_snapshot[l].role != ROLE_OFF;
          slave_map[l*SLOTS_PER_LANE+o]  <= write_snapshot[l].role == ROLE_SLAVE;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      snap_lane_q <= '0;
    end else if (snap_read) begin
      snap_lane_q <= snap_lane;
    end
  end

  assign bank_read = bank_data[snap_lane_q];
  assign snap_data = snapshot_t'({
    SLOT_W'(snap_lane_q) * SLOT_W'(SLOTS_PER_LANE) + SLOT_W'(bank_read.offset), bank_read.fields
  });

  // Records
  bk_meas_build #(
      .CFG       (CFG),
      .snapshot_t(snapshot_t),
      .record_t  (record_t),
      .status_t  (status_t)
  ) u_build (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .taken           (epoch_taken),
      .start           (build_start),
      .epoch           (epoch_last),
      .active_map      (active_map),
      .slave_map       (slave_map),
      .snap_read       (snap_read),
      .snap_lane       (snap_lane),
      .snap_offset     (snap_offset),
      .snap_data       (snap_data),
      .band_valid      (band_valid),
      .band_ready      (band_ready),
      .band_slot       (band_slot),
      .band_phase      (band_phase),
      .band_end        (band_end),
      .verdict_valid   (verdict_valid),
      .verdict_slip    (verdict_slip),
      .status_req_valid(status_req_valid),
      .status_req_ready(status_req_ready),
      .status_req_slot (status_req_slot),
      .status_rsp_valid(status_rsp_valid),
      .status_rsp      (status_rsp),
      .record_valid    (record_valid),
      .record_ready    (record_ready),
      .record          (record),
      .pending         (pending),
      .building        (building),
      .record_built    (record_built)
  );

  // Counters
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      epoch_count      <= '0;
      epoch_skip_count <= '0;
      record_count     <= '0;
    end else begin
      epoch_count      <= epoch_count + 32'(epoch_taken);
      epoch_skip_count <= epoch_skip_count + 32'(epoch_skipped);
      record_count     <= record_count + 32'(record_built);
    end
  end

  always_comb begin
    skip_event = '0;
    skip_event.kind = EV_EPOCH_SKIP;
    skip_event.index = epoch_sample;
  end

  // Skip event
  // A skip while the previous event still waits adds no event.
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      event_valid <= 1'b0;
    end else if (event_valid) begin
      if (event_ready) begin
        event_valid <= 1'b0;
      end
    end else if (epoch_skipped) begin
      event_valid <= 1'b1;
    end
  end

  // The event register has no reset, which makes its flop faster. It is read only while
  // event_valid is high.
  always_ff @(posedge clk) begin
    if (!event_valid && epoch_skipped) begin
      event_out <= skip_event;
    end
  end

`ifndef SYNTHESIS
  // The bank word drops the slot field, so it has to be the top field of the snapshot
  initial begin
    snapshot_t probe;
    probe = '0;
    probe.slot = '1;
    a_slot_on_top : assert (probe[$bits(snapshot_t)-1-:SLOT_W] == '1 && probe[FIELDS_W-1:0] == '0);
  end

  for (genvar l = 0; l < LANES; l++) begin : g_snapshot_checks
    property p_snapshot_in_lane;
      @(posedge clk) disable iff (!unit_rst_n)
          snapshot_valid[l] |-> 32'(snapshot[l].slot) - l * SLOTS_PER_LANE < SLOTS_PER_LANE;
    endproperty
    a_snapshot_in_lane :
    assert property (p_snapshot_in_lane);
  end

  // Snapshots never land while the buffer is being read for records
  property p_no_snapshot_while_building;
    @(posedge clk) disable iff (!unit_rst_n) snapshot_valid != '0 |-> !building;
  endproperty
  a_no_snapshot_while_building :
  assert property (p_no_snapshot_while_building);

  property p_no_write_while_building;
    @(posedge clk) disable iff (!unit_rst_n) write_valid != '0 |-> !building;
  endproperty
  a_no_write_while_building :
  assert property (p_no_write_while_building);

  property p_event_held;
    @(posedge clk) disable iff (!unit_rst_n) event_valid && !event_ready |=> event_valid && $stable(
        event_out
    );
  endproperty
  a_event_held :
  assert property (p_event_held);
`endif

endmodule
