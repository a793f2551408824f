// Formal harness of one lane's commit, restart and update entries with one master and slave pair
module bk_corr_entries_formal
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    localparam int unsigned SLOTS = 2,
    localparam int unsigned FRAME = 16,
    localparam int unsigned AGE_W = 5,
    localparam int unsigned READ_TO_S4 = 4,
    localparam int unsigned READ_TO_S6 = 7
) (
    input logic clk,
    input logic rst_n,

    input logic   [SAMPLE_INDEX_W-1:0] first_index,
    input logic                        blank,
    input logic                        blanked,
    input bk_iq_t [   NUM_STREAMS-1:0] stream,

    input logic        commit_valid,
    input bk_commit_t  commit,
    input logic        restart_valid,
    input bk_restart_t restart,
    input logic        update_valid,
    input bk_update_t  update,

    input bk_tap_entry_t [NUM_TAP_ENTRIES-1:0] tap_table,
    input bk_sec_entry_t [NUM_SEC_ENTRIES-1:0] sec_table,
    input logic                                epoch_arm,
    input logic          [ SAMPLE_INDEX_W-1:0] epoch_index,
    input logic          [CODE_WORD_CHIPS-1:0] code_chips,
    input logic                                code_parity_error,
    input logic                                fifo_pop
);

  localparam bk_cfg_t CFG = '{
      lanes: 1,
      slots_per_lane: SLOTS,
      frame_cycles: FRAME,
      num_pe: 16,
      event_depth: 4,
      job_depth: 8
  };

  // Frames: one sample index per frame, visits in the first SLOTS cycles
  logic [FRAME_CYCLE_W-1:0] frame_cycle;
  bk_frame_t frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cycle <= '0;
      frame.index <= first_index;
    end else begin
      frame_cycle <= frame_cycle == FRAME_CYCLE_W'(FRAME - 1) ? '0 : frame_cycle + 1'b1;
      if (frame_cycle == FRAME_CYCLE_W'(FRAME - 1)) begin
        frame.index <= frame.index + 1'b1;
      end
    end
  end

  assign frame.blank   = blank;
  assign frame.blanked = blanked;
  assign frame.stream  = stream;

  // Last cycle of a block of samples, as bk_corr makes it
  logic block_end;

  assign block_end = frame_cycle == FRAME_CYCLE_W'(FRAME - 1) &&
      frame.index[STEP_BLOCK_W-1:0] == '1;

  // Units
  logic commit_ready;
  logic restart_ready;
  logic update_ready;
  slot_flags_t [SLOTS-1:0] flags;
  flag_update_t [0:0] flag_update;
  entry_write_t [0:0] entry_write;
  logic update_discard;
  bk_role_e status_role;
  logic [GEN_W-1:0] status_generation;
  logic status_config_pending;
  logic status_restart_pending;

  // Notices of the writes, not used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic commit_written_valid;
  bk_commit_t commit_written;
  logic restart_written_valid;
  logic [SLOT_W-1:0] restart_written_slot;
  logic restart_written_pair;
  logic [GEN_W-1:0] restart_written_generation;
  setback_t [0:0] setback;
  /* verilator lint_on UNUSEDSIGNAL */

  bk_corr_config #(
      .CFG(CFG)
  ) config_unit (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .frame_cycle               (frame_cycle),
      .block_end                 (block_end),
      .commit_valid              (commit_valid),
      .commit_ready              (commit_ready),
      .commit                    (commit),
      .restart_valid             (restart_valid),
      .restart_ready             (restart_ready),
      .restart                   (restart),
      .restart_hold              (1'b0),
      .update_valid              (update_valid),
      .update_ready              (update_ready),
      .update                    (update),
      .flags                     (flags),
      .flag_update               (flag_update),
      .entry_write               (entry_write),
      .update_discard            (update_discard),
      .status_slot               ('0),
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

  /* verilator lint_off UNUSEDSIGNAL */
  logic code_read;
  logic [CODE_ADDR_W-1:0] code_addr;
  logic fifo_not_empty;
  bk_dump_t fifo_data;
  logic snapshot_valid;
  bk_snapshot_t snapshot;
  logic overrun;
  logic [SLOT_W-1:0] overrun_slot;
  logic [SAMPLE_INDEX_W-1:0] overrun_index;
  logic late;
  logic [SLOT_W-1:0] late_slot;
  logic [SAMPLE_INDEX_W-1:0] late_index;
  logic [LATE_DETAIL_W-1:0] late_samples;
  logic discard;
  logic visit_parity;
  logic [SLOT_W-1:0] visit_parity_slot;
  logic visit_parity_shadow;
  table_e visit_parity_table;
  logic [SAMPLE_INDEX_W-1:0] visit_parity_index;
  logic commit_parity;
  logic [SLOT_W-1:0] commit_parity_slot;
  logic [SAMPLE_INDEX_W-1:0] commit_parity_index;
  logic code_error;
  logic [SLOT_W-1:0] code_error_slot;
  logic [CODE_ADDR_W-1:0] code_error_word;
  logic [SAMPLE_INDEX_W-1:0] code_error_index;
  /* verilator lint_on UNUSEDSIGNAL */

  bk_corr_lane #(
      .CFG (CFG),
      .LANE(0)
  ) lane (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_cycle        (frame_cycle),
      .frame              (frame),
      .tap_table          (tap_table),
      .sec_table          (sec_table),
      .flags              (flags),
      .flag_update        (flag_update[0]),
      .entry_write        (entry_write[0]),
      .epoch_arm          (epoch_arm),
      .epoch_index        (epoch_index),
      .code_read          (code_read),
      .code_addr          (code_addr),
      .code_chips         (code_chips),
      .code_parity_error  (code_parity_error),
      .fifo_not_empty     (fifo_not_empty),
      .fifo_pop           (fifo_pop),
      .fifo_data          (fifo_data),
      .snapshot_valid     (snapshot_valid),
      .snapshot           (snapshot),
      .overrun            (overrun),
      .overrun_slot       (overrun_slot),
      .overrun_index      (overrun_index),
      .late               (late),
      .late_slot          (late_slot),
      .late_index         (late_index),
      .late_samples       (late_samples),
      .discard            (discard),
      .visit_parity       (visit_parity),
      .visit_parity_slot  (visit_parity_slot),
      .visit_parity_shadow(visit_parity_shadow),
      .visit_parity_table (visit_parity_table),
      .visit_parity_index (visit_parity_index),
      .commit_parity      (commit_parity),
      .commit_parity_slot (commit_parity_slot),
      .commit_parity_index(commit_parity_index),
      .code_error         (code_error),
      .code_error_slot    (code_error_slot),
      .code_error_word    (code_error_word),
      .code_error_index   (code_error_index)
  );

  // Reset once at the start
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (started ? rst_n : !rst_n);
  end

  // Offers are held until taken and keep to the host's rules
  logic update_take;
  logic commit_held;
  logic restart_held;
  bk_commit_t commit_before;
  bk_restart_t restart_before;

  assign update_take = update_valid && update_ready;

  always_ff @(posedge clk) begin
    commit_held <= rst_n && commit_valid && !commit_ready;
    restart_held <= rst_n && restart_valid && !restart_ready;
    commit_before <= commit;
    restart_before <= restart;
  end

  always_comb begin
    if (started && commit_held) begin
      assume (commit_valid && commit == commit_before);
    end
    if (started && restart_held) begin
      assume (restart_valid && restart == restart_before);
    end
    assume (32'(commit.slot) < SLOTS);
    assume (32'(restart.slot) < SLOTS);
    assume (32'(update.slot) < SLOTS);
    if (commit.pair) begin
      assume (commit.slot == '0 && commit.first.role == ROLE_MASTER &&
              commit.second.role == ROLE_SLAVE);
    end else begin
      assume (commit.first.role == ROLE_OFF || commit.first.role == ROLE_SINGLE);
    end
    assume (commit.first.code_length >= CHIP_W'(4));
    assume (commit.second.code_length >= CHIP_W'(4));
  end

  // Commits and restarts wait in the port entries, so the books below follow the cycle in which each
  // leaves its entry, the cycle before its write. The entries' own handshake is checked in the unit.
  logic commit_accept;
  logic restart_accept;
  bk_commit_t commit_accepted;
  bk_restart_t restart_accepted;

  assign commit_accept = config_unit.commit_direct || config_unit.commit_go;
  assign commit_accepted = config_unit.commit_go ? config_unit.commit_q : commit;
  assign restart_accept = config_unit.handoff_go;
  assign restart_accepted = config_unit.handoff_q;

  // Restarts and generations as the entries give them
  logic [SLOTS-1:0] restarted;
  logic [SLOTS-1:0][AGE_W-1:0] restart_age;
  logic [SLOTS-1:0][READ_TO_S6:0] restart_history;
  logic [SLOTS-1:0] restart_written;
  logic [SLOTS-1:0][GEN_W-1:0] generation_written;
  logic [SLOTS-1:0][GEN_W-1:0] generation_taken;
  logic [SLOTS-1:0][GEN_W-1:0] generation_seen;
  logic [SLOTS-1:0][3:0] restart_total;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      restarted[s] = (restart_accept && 32'(restart_accepted.slot) == s) ||
          (commit_accept && commit_accepted.start && 32'(commit_accepted.slot) == s);
    end
  end

  // A restart is written in the cycle after it leaves its entry, and it steps the generation only if no
  // restart is pending then, so the generation that the next cycle checks counts that write too
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      generation_taken[s] = generation_written[s] +
          GEN_W'(restart_written[s] && !flags[s].restart_pending);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_age <= '1;
      restart_written <= '0;
      generation_written <= '0;
      generation_seen <= '0;
      restart_total <= '0;
      restart_history <= '0;
    end else begin
      generation_seen <= generation_taken;
      restart_written <= restarted;
      generation_written <= generation_taken;
      for (int s = 0; s < SLOTS; s++) begin
        restart_history[s] <= {restart_history[s][READ_TO_S6-1:0], restarted[s]};
        if (restarted[s]) begin
          restart_age[s]   <= AGE_W'(1);
          restart_total[s] <= restart_total[s] + 1'b1;
        end else if (restart_age[s] != '1) begin
          restart_age[s] <= restart_age[s] + 1'b1;
        end
      end
    end
  end

  // Generations are four bits, so no slot gets 15 restarts in one run
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      assume (restart_total[s] != 4'hf);
    end
  end

  // Dumps carry the generation of the last restart applied, and a restart written and not yet
  // applied holds the current generation, so no loop update can carry it until the restart applies
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      if (update_valid && 32'(update.slot) == s && (flags[s].restart_pending || restart_written[s])) begin
        assume (update.generation != generation_taken[s]);
      end
    end
  end

  // Updates stored, and whether a restart came at or after the stored one, as a visit reads them
  logic [SLOTS-1:0] update_stored;
  logic [SLOTS-1:0] stored_now;
  logic [SLOTS-1:0] restarted_now;
  logic [SLOTS-1:0][4:0] stored_count;
  logic [SLOTS-1:0][4:0] stored_seen;
  logic [SLOTS-1:0] stale_stored;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      update_stored[s] = update_take && 32'(update.slot) == s &&
          update.generation == generation_taken[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_now <= '0;
      restarted_now <= '0;
      stored_count <= '0;
      stored_seen <= '0;
      stale_stored <= '0;
    end else begin
      stored_seen <= stored_count;
      stored_now <= update_stored;
      restarted_now <= restarted;
      for (int s = 0; s < SLOTS; s++) begin
        if (update_stored[s]) begin
          stored_count[s] <= stored_count[s] + 1'b1;
        end
        if (stored_now[s]) begin
          stale_stored[s] <= restarted_now[s];
        end else if (restarted_now[s]) begin
          stale_stored[s] <= 1'b1;
        end
      end
    end
  end

  // What each slot's visit saw in its read cycle, carried to S4
  typedef struct packed {
    logic [GEN_W-1:0] generation;
    logic [4:0] stored;
    logic stale;
  } seen_t;

  seen_t [SLOTS-1:0] seen_now;
  seen_t [READ_TO_S4-1:0][SLOTS-1:0] seen_line;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      seen_now[s] = '{
          generation: generation_seen[s],
          stored: stored_seen[s],
          stale: stale_stored[s]
      };
    end
  end

  always_ff @(posedge clk) begin
    seen_line <= {seen_line[READ_TO_S4-2:0], seen_now};
  end

  seen_t visit_seen;
  logic [SLOTS-1:0][4:0] consumed;
  logic [0:0] visit_slot;

  assign visit_slot = lane.r4.offset[0];
  assign visit_seen = seen_line[READ_TO_S4-1][visit_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumed <= '0;
    end else if (lane.r4.valid && lane.r4.record_update) begin
      consumed[visit_slot] <= visit_seen.stored;
    end
  end

  // A restart is never lost: its pending flag clears only in a visit that read it
  logic [SLOTS-1:0] restart_pending_before;
  logic [SLOTS-1:0] config_pending_before;
  logic [SLOTS-1:0] pair_pending_before;
  logic [SLOTS-1:0] restart_cleared;
  logic [SLOTS-1:0] config_cleared;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending_before <= '0;
      config_pending_before <= '0;
      pair_pending_before <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        restart_pending_before[s] <= flags[s].restart_pending;
        config_pending_before[s] <= flags[s].pending;
        pair_pending_before[s] <= flags[s].pair_pending;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      restart_cleared[s] = restart_pending_before[s] && !flags[s].restart_pending;
      config_cleared[s]  = config_pending_before[s] && !flags[s].pending;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    // A restart that leaves its buffer in the cycle before the clear shows only from the next cycle
    a_restart_cleared_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        !restart_cleared[s] || restart_history[s][READ_TO_S6:1] == '0);

    a_restart_pending_while_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        restart_age[s] != AGE_W'(2) || flags[s].restart_pending);
  end

  // A restart applies with the generation of the last restart written before the visit
  a_restart_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lane.r4.valid && lane.r4.fill) || lane.r4.st.generation == visit_seen.generation);

  // No update taken before a restart applies after it
  a_update_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lane.r4.valid && lane.r4.update_applied) || !visit_seen.stale);

  // Each stored update is used at most once, so one update per dump applies at most once
  a_update_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lane.r4.valid && lane.r4.update_applied) || visit_seen.stored != consumed[visit_slot]);

  // Active configs as written, the pair shadow a master reads and the odd shadow a slave reads
  bk_slot_cfg_t [SLOTS-1:0] active;
  logic [SLOTS-1:0] active_known;
  bk_slot_cfg_t pair_shadow;
  bk_slot_cfg_t odd_shadow;
  bk_slot_cfg_t [READ_TO_S6:0] pair_shadow_line;
  bk_slot_cfg_t [READ_TO_S6:0] odd_shadow_line;
  logic config_write;
  logic config_slot;
  bk_slot_cfg_t config_data;

  assign config_write = lane.config_we;
  assign config_slot  = lane.config_waddr;
  assign config_data  = bk_slot_cfg_t'(lane.config_wdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_known <= '0;
    end else if (config_write) begin
      active_known[config_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (config_write) begin
      active[config_slot] <= config_data;
    end
    if (commit_accept && commit_accepted.pair) begin
      pair_shadow <= commit_accepted.second;
    end
    if (commit_accept && !commit_accepted.pair && commit_accepted.slot[0]) begin
      odd_shadow <= commit_accepted.first;
    end
    pair_shadow_line <= {pair_shadow_line[READ_TO_S6-1:0], pair_shadow};
    odd_shadow_line  <= {odd_shadow_line[READ_TO_S6-1:0], odd_shadow};
  end

  // Pending flags as each visit read them, seen from its S6
  logic [READ_TO_S6-2:0][SLOTS-1:0] pending_line;
  logic [READ_TO_S6-2:0] pair_line;
  logic [SLOTS-1:0] pending_now;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      pending_now[s] = flags[s].pending;
    end
  end

  always_ff @(posedge clk) begin
    pending_line <= {pending_line[READ_TO_S6-3:0], pending_now};
    pair_line <= {pair_line[READ_TO_S6-3:0], flags[0].pending && flags[0].pair_pending};
  end

  // A config changes only in a visit that saw a commit of its own, or of its pair for the odd slot
  logic config_change;
  logic read_pending;
  logic master_pair_read;
  logic master_write_before;
  logic master_change_before;
  logic pair_applied;

  assign config_change = config_write && active_known[config_slot] &&
      config_data != active[config_slot];
  assign read_pending = pending_line[READ_TO_S6-2][config_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      master_pair_read <= 1'b0;
      master_write_before <= 1'b0;
      master_change_before <= 1'b0;
    end else begin
      master_write_before <= config_write && config_slot == 1'b0;
      master_pair_read <= config_write && config_slot == 1'b0 && pair_line[READ_TO_S6-2];
      master_change_before <= config_change && config_slot == 1'b0;
    end
  end

  assign pair_applied = master_pair_read && (master_change_before || config_cleared[0]);

  a_change_has_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !config_change || read_pending || (config_slot == 1'b1 && master_pair_read));

  // The slave takes the pair shadow of the master's read cycle in the frame in which its master
  // applies, unless its own commit applies in the same visit and it ends on that, the odd shadow of
  // its own read cycle
  logic own_applied;

  assign own_applied = flag_update[0].valid && flag_update[0].offset == SLOT_W'(1) &&
      flag_update[0].clear_pending;

  function automatic bk_slot_cfg_t as_written(input bk_slot_cfg_t slot_config);
    return slot_config.role == ROLE_OFF ? '0 : slot_config;
  endfunction

  a_pair_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pair_applied || (config_write && config_slot == 1'b1 &&
      (config_data == as_written(
      pair_shadow_line[READ_TO_S6]
  ) || own_applied && config_data == as_written(
      odd_shadow_line[READ_TO_S6-1]
  ))));

  // A pending flag rises only after a commit to its slot
  for (genvar s = 0; s < SLOTS; s++) begin : g_pending
    logic committed_before;
    logic committed_earlier;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        committed_before  <= 1'b0;
        committed_earlier <= 1'b0;
      end else begin
        committed_before  <= commit_accept && 32'(commit_accepted.slot) == s;
        committed_earlier <= committed_before;
      end
    end

    a_pending_from_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        config_pending_before[s] || !flags[s].pending || committed_earlier);
  end

  // Reachability
  c_update_applied :
  cover property (@(posedge clk) disable iff (!rst_n) lane.r4.valid && lane.r4.update_applied);

  c_stale_update_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      lane.r4.valid && lane.r4.record_update && !lane.r4.update_applied && visit_seen.stale);

  c_restart_replaced :
  cover property (@(posedge clk) disable iff (!rst_n)
      lane.r4.valid && lane.r4.fill && restart_age[visit_slot] < AGE_W'(READ_TO_S4 + 3));

  c_pair_at_once :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair_applied && !lane.r7_dump.dump && config_data.role == ROLE_SLAVE);

endmodule
