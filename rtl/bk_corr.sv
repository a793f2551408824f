// Correlator: four tracking lanes, their entry tables, the code unit and the dump and event outputs
//
// Commits, restarts and loop updates are written into per-lane entry tables and per-slot flags. Each
// lane visits its slots one per cycle in frame order, takes chips from the code unit, and pushes
// dumps into its own FIFO, from which a round-robin arbiter fills the single dump output.
module bk_corr
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type frame_t = bk_frame_t,
    parameter type commit_t = bk_commit_t,
    parameter type restart_t = bk_restart_t,
    parameter type update_t = bk_update_t,
    parameter type code_req_t = bk_code_req_t,
    parameter type code_rsp_t = bk_code_rsp_t,
    parameter type dump_t = bk_dump_t,
    parameter type snapshot_t = bk_snapshot_t,
    parameter type event_t = bk_event_t,
    parameter type tap_entry_t = bk_tap_entry_t,
    parameter type sec_entry_t = bk_sec_entry_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned SLOTS_PER_LANE = CFG.slots_per_lane,
    localparam int unsigned SLOTS = LANES * SLOTS_PER_LANE
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Frames
    input  logic                                           frame_start,
    input  logic         [  FRAME_CYCLE_W-1:0]             frame_cycle,
    input  frame_t                                         frame,
    // Entries
    input  logic                                           commit_valid,
    output logic                                           commit_ready,
    input  commit_t                                        commit,
    input  logic                                           restart_valid,
    output logic                                           restart_ready,
    input  restart_t                                       restart,
    input  logic                                           restart_hold,
    input  logic                                           update_valid,
    output logic                                           update_ready,
    input  update_t                                        update,
    // Host code RAM access
    input  logic                                           code_req_valid,
    output logic                                           code_req_ready,
    input  code_req_t                                      code_req,
    output logic                                           code_rsp_valid,
    output code_rsp_t                                      code_rsp,
    // Tables
    input  tap_entry_t   [NUM_TAP_ENTRIES-1:0]             tap_table,
    input  sec_entry_t   [NUM_SEC_ENTRIES-1:0]             sec_table,
    // Epochs
    input  logic                                           epoch_arm,
    input  logic         [ SAMPLE_INDEX_W-1:0]             epoch_index,
    // Dumps, snapshots, events
    output logic                                           dump_valid,
    input  logic                                           dump_ready,
    output dump_t                                          dump,
    output logic         [          LANES-1:0]             snapshot_valid,
    output snapshot_t    [          LANES-1:0]             snapshot,
    output logic                                           event_valid,
    input  logic                                           event_ready,
    output event_t                                         event_out,
    output logic         [          LANES-1:0]             state_error_valid,
    output logic         [          LANES-1:0][SLOT_W-1:0] state_error_slot,
    output table_e       [          LANES-1:0]             state_error_table,
    // Slot status
    input  logic         [         SLOT_W-1:0]             status_slot,
    output bk_role_e                                       status_role,
    output logic         [          GEN_W-1:0]             status_generation,
    output logic                                           status_config_pending,
    output logic                                           status_restart_pending,
    // Notices of writes
    output logic                                           commit_written_valid,
    output commit_t                                        commit_written,
    output logic                                           restart_written_valid,
    output logic         [         SLOT_W-1:0]             restart_written_slot,
    output logic                                           restart_written_pair,
    output logic         [          GEN_W-1:0]             restart_written_generation,
    output logic         [          LANES-1:0]             setback_valid,
    output logic         [          LANES-1:0][SLOT_W-1:0] setback_slot,
    output logic         [          LANES-1:0][ GEN_W-1:0] setback_generation,
    // Counters
    output logic         [        COUNT_W-1:0]             overrun_count,
    output logic         [        COUNT_W-1:0]             late_count,
    output logic         [        COUNT_W-1:0]             discard_count,
    output logic         [        COUNT_W-1:0]             state_parity_count,
    output logic         [        COUNT_W-1:0]             code_parity_count,
    output logic         [        COUNT_W-1:0]             event_drop_count,
    // Acquisition code source
    input  logic                                           acq_copy_start,
    input  logic         [         LANE_W-1:0]             acq_copy_lane,
    input  logic         [    TAP_INDEX_W-1:0]             acq_copy_code,
    output logic                                           acq_copy_busy,
    output logic                                           acq_copy_error,
    input  bk_code_src_e                                   acq_code_src,
    input  logic         [    TAP_INDEX_W-1:0]             acq_code_index,
    input  logic         [         CHIP_W-1:0]             acq_code_length,
    input  logic         [         LFSR_W-1:0]             acq_lfsr1_init,
    input  logic         [         LFSR_W-1:0]             acq_lfsr2_init,
    input  logic                                           acq_code_restart,
    input  logic                                           acq_code_advance,
    output logic                                           acq_code_chip
);

  // Registered reset stage
  logic unit_rst_n;

  bk_reset_stage u_reset_stage (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(unit_rst_n)
  );

  // Entries and flags
  slot_flags_t [SLOTS-1:0] flags;
  flag_update_t [LANES-1:0] flag_update;
  entry_write_t [LANES-1:0] entry_write;
  logic write_discard;
  logic block_end;
  setback_t [LANES-1:0] setback;

  // Last cycle of a block of samples, for the generation step limit
  assign block_end = 32'(frame_cycle) == CFG.frame_cycles - 1 &&
      frame.index[STEP_BLOCK_W-1:0] == '1;

  bk_corr_config #(
      .CFG      (CFG),
      .commit_t (commit_t),
      .restart_t(restart_t),
      .update_t (update_t)
  ) u_config (
      .clk                       (clk),
      .rst_n                     (unit_rst_n),
      .frame_cycle               (frame_cycle),
      .block_end                 (block_end),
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
      .flags                     (flags),
      .flag_update               (flag_update),
      .entry_write               (entry_write),
      .update_discard            (write_discard),
      .status_slot               (status_slot),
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
      .setback                   (setback)
  );

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      setback_valid[l] = setback[l].valid;
      setback_slot[l] = setback[l].slot;
      setback_generation[l] = setback[l].generation;
    end
  end

  // Code unit
  logic [LANES-1:0] code_read;
  logic [LANES-1:0][CODE_ADDR_W-1:0] code_addr;
  logic [LANES-1:0][CODE_WORD_CHIPS-1:0] code_chips;
  logic [LANES-1:0] code_parity_error;

  bk_code #(
      .CFG        (CFG),
      .code_req_t (code_req_t),
      .code_rsp_t (code_rsp_t),
      .tap_entry_t(tap_entry_t)
  ) u_code (
      .clk              (clk),
      .rst_n            (unit_rst_n),
      .tap_table        (tap_table),
      .lane_read        (code_read),
      .lane_addr        (code_addr),
      .lane_chips       (code_chips),
      .lane_parity_error(code_parity_error),
      .code_req_valid   (code_req_valid),
      .code_req_ready   (code_req_ready),
      .code_req         (code_req),
      .code_rsp_valid   (code_rsp_valid),
      .code_rsp         (code_rsp),
      .acq_copy_start   (acq_copy_start),
      .acq_copy_lane    (acq_copy_lane),
      .acq_copy_code    (acq_copy_code),
      .acq_copy_busy    (acq_copy_busy),
      .acq_copy_error   (acq_copy_error),
      .acq_code_src     (acq_code_src),
      .acq_code_index   (acq_code_index),
      .acq_code_length  (acq_code_length),
      .acq_lfsr1_init   (acq_lfsr1_init),
      .acq_lfsr2_init   (acq_lfsr2_init),
      .acq_code_restart (acq_code_restart),
      .acq_code_advance (acq_code_advance),
      .acq_code_chip    (acq_code_chip)
  );

  // Lanes
  logic [LANES-1:0] fifo_not_empty;
  logic [LANES-1:0] fifo_pop;
  dump_t [LANES-1:0] fifo_data;
  logic [LANES-1:0] overrun;
  logic [LANES-1:0][SLOT_W-1:0] overrun_slot;
  logic [LANES-1:0][SAMPLE_INDEX_W-1:0] overrun_index;
  logic [LANES-1:0] late;
  logic [LANES-1:0][SLOT_W-1:0] late_slot;
  logic [LANES-1:0][LATE_DETAIL_W-1:0] late_samples;
  logic [LANES-1:0][SAMPLE_INDEX_W-1:0] late_index;
  logic [LANES-1:0] discard;
  logic [LANES-1:0] visit_parity;
  logic [LANES-1:0][SLOT_W-1:0] visit_parity_slot;
  logic [LANES-1:0] visit_parity_shadow;
  table_e [LANES-1:0] visit_parity_table;
  logic [LANES-1:0][SAMPLE_INDEX_W-1:0] visit_parity_index;
  logic [LANES-1:0] commit_parity;
  logic [LANES-1:0][SLOT_W-1:0] commit_parity_slot;
  logic [LANES-1:0][SAMPLE_INDEX_W-1:0] commit_parity_index;
  logic [LANES-1:0] code_error;
  logic [LANES-1:0][SLOT_W-1:0] code_error_slot;
  logic [LANES-1:0][CODE_ADDR_W-1:0] code_error_word;
  logic [LANES-1:0][SAMPLE_INDEX_W-1:0] code_error_index;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    bk_corr_lane #(
        .CFG        (CFG),
        .LANE       (l),
        .frame_t    (frame_t),
        .dump_t     (dump_t),
        .snapshot_t (snapshot_t),
        .tap_entry_t(tap_entry_t),
        .sec_entry_t(sec_entry_t)
    ) u_lane (
        .clk                (clk),
        .rst_n              (unit_rst_n),
        .frame_cycle        (frame_cycle),
        .frame              (frame),
        .tap_table          (tap_table),
        .sec_table          (sec_table),
        .flags              (flags[l*SLOTS_PER_LANE+:SLOTS_PER_LANE]),
        .flag_update        (flag_update[l]),
        .entry_write        (entry_write[l]),
        .epoch_arm          (epoch_arm),
        .epoch_index        (epoch_index),
        .code_read          (code_read[l]),
        .code_addr          (code_addr[l]),
        .code_chips         (code_chips[l]),
        .code_parity_error  (code_parity_error[l]),
        .fifo_not_empty     (fifo_not_empty[l]),
        .fifo_pop           (fifo_pop[l]),
        .fifo_data          (fifo_data[l]),
        .snapshot_valid     (snapshot_valid[l]),
        .snapshot           (snapshot[l]),
        .overrun            (overrun[l]),
        .overrun_slot       (overrun_slot[l]),
        .overrun_index      (overrun_index[l]),
        .late               (late[l]),
        .late_slot          (late_slot[l]),
        .late_index         (late_index[l]),
        .late_samples       (late_samples[l]),
        .discard            (discard[l]),
        .visit_parity       (visit_parity[l]),
        .visit_parity_slot  (visit_parity_slot[l]),
        .visit_parity_shadow(visit_parity_shadow[l]),
        .visit_parity_table (visit_parity_table[l]),
        .visit_parity_index (visit_parity_index[l]),
        .commit_parity      (commit_parity[l]),
        .commit_parity_slot (commit_parity_slot[l]),
        .commit_parity_index(commit_parity_index[l]),
        .code_error         (code_error[l]),
        .code_error_slot    (code_error_slot[l]),
        .code_error_word    (code_error_word[l]),
        .code_error_index   (code_error_index[l])
    );

    // The earlier visit wins the error port when two visits of a lane report in one cycle
    assign state_error_valid[l] = visit_parity[l] || commit_parity[l];
    assign state_error_slot[l]  = visit_parity[l] ? visit_parity_slot[l] : commit_parity_slot[l];
    assign state_error_table[l] = visit_parity[l] ? visit_parity_table[l] : TABLE_SHADOW;
  end

  // Dump output
  bk_corr_dump_arb #(
      .LANES (LANES),
      .dump_t(dump_t)
  ) u_arb (
      .clk       (clk),
      .rst_n     (unit_rst_n),
      .not_empty (fifo_not_empty),
      .pop       (fifo_pop),
      .pop_data  (fifo_data),
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .dump      (dump)
  );

  // Events
  bk_corr_events #(
      .LANES  (LANES),
      .event_t(event_t)
  ) u_events (
      .clk                (clk),
      .rst_n              (unit_rst_n),
      .overrun            (overrun),
      .overrun_slot       (overrun_slot),
      .overrun_index      (overrun_index),
      .late               (late),
      .late_slot          (late_slot),
      .late_samples       (late_samples),
      .late_index         (late_index),
      .visit_parity       (visit_parity),
      .visit_parity_slot  (visit_parity_slot),
      .visit_parity_shadow(visit_parity_shadow),
      .visit_parity_index (visit_parity_index),
      .commit_parity      (commit_parity),
      .commit_parity_slot (commit_parity_slot),
      .commit_parity_index(commit_parity_index),
      .code_error         (code_error),
      .code_error_slot    (code_error_slot),
      .code_error_word    (code_error_word),
      .code_error_index   (code_error_index),
      .event_valid        (event_valid),
      .event_ready        (event_ready),
      .event_out          (event_out),
      .drop_count         (event_drop_count)
  );

  // Counters
  function automatic logic [COUNT_W-1:0] ones(input logic [LANES-1:0] bits);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      total = total + COUNT_W'(bits[l]);
    end
    return total;
  endfunction

  // Increments are registered first, so each counter add starts from flops
  logic [LANES-1:0] overrun_q;
  logic [LANES-1:0] late_q;
  logic [LANES-1:0] discard_q;
  logic write_discard_q;
  logic [LANES-1:0] visit_parity_q;
  logic [LANES-1:0] commit_parity_q;
  logic [LANES-1:0] code_error_q;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      overrun_q <= '0;
      late_q <= '0;
      discard_q <= '0;
      write_discard_q <= 1'b0;
      visit_parity_q <= '0;
      commit_parity_q <= '0;
      code_error_q <= '0;
      overrun_count <= '0;
      late_count <= '0;
      discard_count <= '0;
      state_parity_count <= '0;
      code_parity_count <= '0;
    end else begin
      overrun_q <= overrun;
      late_q <= late;
      discard_q <= discard;
      write_discard_q <= write_discard;
      visit_parity_q <= visit_parity;
      commit_parity_q <= commit_parity;
      code_error_q <= code_error;
      overrun_count <= overrun_count + ones(overrun_q);
      late_count <= late_count + ones(late_q);
      discard_count <= discard_count + ones(discard_q) + COUNT_W'(write_discard_q);
      state_parity_count <= state_parity_count + ones(visit_parity_q) + ones(commit_parity_q);
      code_parity_count <= code_parity_count + ones(code_error_q);
    end
  end

`ifndef SYNTHESIS
  // Not at the edge that releases the reset, as in the frame timer
  property p_frame_start_at_cycle_zero;
    @(posedge clk) disable iff (!unit_rst_n) unit_rst_n |-> frame_start == (frame_cycle == '0);
  endproperty
  a_frame_start_at_cycle_zero :
  assume property (p_frame_start_at_cycle_zero);

  property p_update_held;
    @(posedge clk) disable iff (!unit_rst_n) update_valid && !update_ready |=> update_valid && $stable(
        update
    );
  endproperty
  a_update_held :
  assume property (p_update_held);

  property p_dump_held;
    @(posedge clk) disable iff (!unit_rst_n) dump_valid && !dump_ready |=> dump_valid && $stable(
        dump
    );
  endproperty
  a_dump_held :
  assert property (p_dump_held);
`endif

endmodule
