// Commits, restarts and loop updates into the lanes' entry tables, and the per-slot flags
//
// A commit or restart offered on a port is taken into a one-entry skid whenever the entry is free,
// so both readies are registers. A commit without start goes straight on when no handoff is near;
// otherwise the entry waits for the restart priority, the visit hold and the slot's block, all
// looked up on the registered entry. A transfer that leaves in cycle T is written in T + 1, and a
// lane visit between its read cycle and S6 does not clear a flag that a write has just set again.
module bk_corr_config
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type commit_t = bk_commit_t,
    parameter type restart_t = bk_restart_t,
    parameter type update_t = bk_update_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned SLOTS_PER_LANE = CFG.slots_per_lane,
    localparam int unsigned FRAME_CYCLES = CFG.frame_cycles,
    localparam int unsigned SLOTS = LANES * SLOTS_PER_LANE
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic         [FRAME_CYCLE_W-1:0] frame_cycle,
    input  logic                             block_end,
    input  logic                             commit_valid,
    output logic                             commit_ready,
    input  commit_t                          commit,
    input  logic                             restart_valid,
    output logic                             restart_ready,
    input  restart_t                         restart,
    input  logic                             restart_hold,
    input  logic                             update_valid,
    output logic                             update_ready,
    input  update_t                          update,
    output slot_flags_t  [        SLOTS-1:0] flags,
    input  flag_update_t [        LANES-1:0] flag_update,
    output entry_write_t [        LANES-1:0] entry_write,
    output logic                             update_discard,
    input  logic         [       SLOT_W-1:0] status_slot,
    output bk_role_e                         status_role,
    output logic         [        GEN_W-1:0] status_generation,
    output logic                             status_config_pending,
    output logic                             status_restart_pending,
    output logic                             commit_written_valid,
    output commit_t                          commit_written,
    output logic                             restart_written_valid,
    output logic         [       SLOT_W-1:0] restart_written_slot,
    output logic                             restart_written_pair,
    output logic         [        GEN_W-1:0] restart_written_generation,
    output setback_t     [        LANES-1:0] setback
);

  localparam int unsigned STALE_STAGES = 7;
  localparam int unsigned LAST = STALE_STAGES - 1;
  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);

  logic alive;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  // A handoff goes ahead of a commit, and no commit leaves while the job queue decides on its
  // handoff or while the handoff's restart waits. A restart waits while its slot's visit is between
  // the read cycle and S6, so that the restart flag it meets is settled and tells exactly whether an
  // earlier restart is still pending. It also waits while its slot's generation has stepped in this
  // block. All of these act on the registered entries.
  logic commit_held;
  logic restart_held;
  logic commit_stepped;
  logic restart_stepped;
  logic commit_take;
  logic restart_take;
  logic commit_open;
  logic restart_open;
  logic commit_clear;
  logic commit_direct;
  logic commit_go;
  logic handoff_go;
  logic commit_parked;
  logic handoff_parked;
  logic commit_parked_next;
  logic handoff_parked_next;

  assign commit_take = commit_valid && commit_open;
  assign restart_take = restart_valid && restart_open;
  assign commit_clear = !restart_valid && !restart_hold && !handoff_parked;
  assign commit_direct = commit_take && !commit.start && commit_clear;
  assign commit_go = commit_parked && commit_clear && !commit_held && !commit_stepped;
  assign handoff_go = handoff_parked && !restart_held && !restart_stepped;
  assign commit_parked_next = commit_parked ? !commit_go : commit_take && !commit_direct;
  assign handoff_parked_next = handoff_parked ? !handoff_go : restart_take;
  assign update_ready = alive;

  // Entries and writes
  // A commit register doubles as the skid entry: a new offer can only be taken in the cycle its
  // predecessor is written, and it lands at the end of that cycle. The handoff register works the
  // same way. The handoff's generation and the update's sequence bit are made here, so their input
  // fields go unread.
  logic commit_write;
  commit_t commit_q;
  logic handoff_write;
  /* verilator lint_off UNUSEDSIGNAL */
  restart_t handoff_q;
  update_t update_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic update_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_open    <= 1'b0;
      restart_open   <= 1'b0;
      commit_parked  <= 1'b0;
      handoff_parked <= 1'b0;
      commit_write   <= 1'b0;
      handoff_write  <= 1'b0;
      update_write   <= 1'b0;
    end else begin
      commit_open    <= !commit_parked_next;
      restart_open   <= !handoff_parked_next;
      commit_parked  <= commit_parked_next;
      handoff_parked <= handoff_parked_next;
      commit_write   <= commit_direct || commit_go;
      handoff_write  <= handoff_go;
      update_write   <= update_valid && update_ready;
    end
  end

  // The ready ports are copies of the internal readies in flops without a reset, which are faster.
  // Each copy loads low while the unit is in reset and the port is masked by the reset, so both
  // ports fall as the reset asserts and rise in the same cycle as the internal readies.
  logic commit_ready_copy;
  logic restart_ready_copy;

  always_ff @(posedge clk) begin
    commit_ready_copy  <= rst_n && !commit_parked_next;
    restart_ready_copy <= rst_n && !handoff_parked_next;
  end

  assign commit_ready  = commit_ready_copy && rst_n;
  assign restart_ready = restart_ready_copy && rst_n;

  // The update's lane, offset and one-hot slot are decoded as it is taken, so that its generation
  // test and the writes it gates start from registers
  logic [LANE_W-1:0] update_lane;
  logic [SLOT_W-1:0] update_offset;
  logic [ SLOTS-1:0] update_hit;

  always_ff @(posedge clk) begin
    if (commit_take) begin
      commit_q <= commit;
    end
    if (restart_take) begin
      handoff_q <= restart;
    end
    if (update_valid && update_ready) begin
      update_q <= update;
      update_lane <= lane_of(update.slot, SLOTS_PER_LANE);
      update_offset <= offset_of(update.slot, SLOTS_PER_LANE);
      for (int unsigned i = 0; i < SLOTS; i++) begin
        update_hit[i] <= 32'(update.slot) == i;
      end
    end
  end

  // The notice port has its own copy of the commit entry. The entry itself drives the shadow
  // write data of every lane, and its inverters made the port late.
  (* keep *) commit_t commit_notice;

  always_ff @(posedge clk) begin
    if (commit_take) begin
      commit_notice <= commit;
    end
  end

  // Slot positions of the writes
  logic [LANE_W-1:0] commit_lane;
  logic [SLOT_W-1:0] commit_offset;
  logic [LANE_W-1:0] handoff_lane;
  logic [SLOT_W-1:0] handoff_offset;
  logic restart_write;
  logic [LANE_W-1:0] restart_lane;
  logic [SLOT_W-1:0] restart_offset;
  logic [SLOT_W-1:0] restart_slot;
  logic [SLOT_W-1:0] update_slot;

  assign commit_lane = lane_of(commit_q.slot, SLOTS_PER_LANE);
  assign commit_offset = offset_of(commit_q.slot, SLOTS_PER_LANE);
  assign handoff_lane = lane_of(handoff_q.slot, SLOTS_PER_LANE);
  assign handoff_offset = offset_of(handoff_q.slot, SLOTS_PER_LANE);
  assign update_slot = update_q.slot;

  // The two restart sources never write in one cycle, because a commit waits for a handoff
  assign restart_write = handoff_write || (commit_write && commit_q.start);
  assign restart_lane = handoff_write ? handoff_lane : commit_lane;
  assign restart_offset = handoff_write ? handoff_offset : commit_offset;
  assign restart_slot = handoff_write ? handoff_q.slot : commit_q.slot;

  // Per-slot flags
  bk_role_e [SLOTS-1:0] role;
  logic [SLOTS-1:0] run;
  logic [SLOTS-1:0] pending;
  logic [SLOTS-1:0] pair_pending;
  logic [SLOTS-1:0] restart_pending;
  logic [SLOTS-1:0] entry_seq;
  logic [SLOTS-1:0] record_seq;
  logic [SLOTS-1:0][GEN_W-1:0] generation;

  logic restart_slot_valid;
  logic commit_slot_valid;
  logic update_accepted;
  logic [SLOTS-1:0] update_current;
  logic [LANES-1:0] update_lane_accepted;
  logic [SLOT_INDEX_W-1:0] commit_index;
  logic [SLOT_INDEX_W-1:0] restart_index;
  logic [SLOT_INDEX_W-1:0] update_index;

  assign commit_index = SLOT_INDEX_W'(commit_q.slot);
  assign restart_index = SLOT_INDEX_W'(restart_slot);
  assign update_index = SLOT_INDEX_W'(update_slot);

  assign commit_slot_valid = 32'(commit_q.slot) < SLOTS;
  assign restart_slot_valid = 32'(restart_slot) < SLOTS;
  // Table reads select by equality, so no index can pass the end of a table of SLOTS entries
  logic [GEN_W-1:0] restart_slot_generation;
  logic restart_slot_pending;

  always_comb begin
    restart_slot_generation = '0;
    restart_slot_pending = 1'b0;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (restart_index == SLOT_INDEX_W'(i)) begin
        restart_slot_generation = generation[i];
        restart_slot_pending = restart_pending[i];
      end
    end
  end

  // An update is accepted when its slot exists and still has the generation it was made for. A slot
  // past the table has no hit bit, so it is never accepted.
  always_comb begin
    for (int unsigned i = 0; i < SLOTS; i++) begin
      update_current[i] = update_hit[i] && update_q.generation == generation[i];
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      update_lane_accepted[l] = update_write && |update_current[l*SLOTS_PER_LANE+:SLOTS_PER_LANE];
    end
  end

  assign update_accepted = |update_lane_accepted;
  assign update_discard  = update_write && !update_accepted;

  // A restart that replaces a pending one keeps its generation, so the generation moves only once
  // per restart the lane has applied, however many are written in between
  logic [GEN_W-1:0] restart_generation;

  assign restart_generation = restart_slot_pending ? restart_slot_generation :
      restart_slot_generation + 1'b1;

  // Generation steps, one per slot and block
  // A generation that came round within 256 samples would let an update of its earlier use pass
  // as current. With one step per 32-sample block, fifteen steps take more than 416 samples.
  logic [SLOTS-1:0] stepped;
  logic step_write;

  assign step_write = restart_write && restart_slot_valid && !restart_slot_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stepped <= '0;
    end else if (block_end) begin
      stepped <= '0;
    end else if (step_write) begin
      stepped[restart_index] <= 1'b1;
    end
  end

  always_comb begin
    commit_stepped  = 1'b0;
    restart_stepped = 1'b0;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (32'(commit_q.slot) == i) begin
        commit_stepped = commit_q.start && stepped[i];
      end
      if (32'(handoff_q.slot) == i) begin
        restart_stepped = stepped[i];
      end
    end
  end

  // Notices of the writes, straight from registers
  assign commit_written_valid = commit_write;
  assign commit_written = commit_notice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_written_valid      <= 1'b0;
      restart_written_slot       <= '0;
      restart_written_pair       <= 1'b0;
      restart_written_generation <= '0;
    end else begin
      restart_written_valid      <= restart_write && restart_slot_valid;
      restart_written_slot       <= restart_slot;
      restart_written_pair       <= !handoff_write && commit_q.pair;
      restart_written_generation <= restart_generation;
    end
  end

  // Parity of the restart entry, taken on each source's registered fields and picked, because the
  // source select drives the whole entry and the tree behind it was late into the restart tables
  logic handoff_fields_parity;
  logic commit_fields_parity;
  logic restart_parity;

  assign handoff_fields_parity = ^{handoff_q.apply_index, handoff_q.carr_freq, handoff_q.code_rate};
  assign commit_fields_parity = ^{commit_q.apply_index, commit_q.first.carr_freq, commit_q.first.code_rate};
  assign restart_parity = (handoff_write ? handoff_fields_parity : commit_fields_parity) ^
      (^restart_generation);

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      entry_write[l] = '0;
      entry_write[l].shadow_addr = commit_offset[SLOT_W-1:1];
      entry_write[l].own_shadow = commit_q.first;
      entry_write[l].pair_shadow = commit_q.second;
      entry_write[l].update_offset = update_offset;
      entry_write[l].update.generation = update_q.generation;
      entry_write[l].update.apply_index = update_q.apply_index;
      entry_write[l].update.carr_freq = update_q.carr_freq;
      entry_write[l].update.code_rate = update_q.code_rate;
      entry_write[l].update.rel_freq = update_q.rel_freq;
      entry_write[l].update.rel_phase_step = update_q.rel_phase_step;
      entry_write[l].update.epoch_adjust = update_q.epoch_adjust;
      entry_write[l].update.sec_adjust = update_q.sec_adjust;
      entry_write[l].update.sec_sync = update_q.sec_sync;
      entry_write[l].update.full_periods = update_q.full_periods;
      entry_write[l].restart_offset = restart_offset;
      entry_write[l].restart.generation = restart_generation;
      entry_write[l].restart_parity = restart_parity;
      if (handoff_write) begin
        entry_write[l].restart.apply_index = handoff_q.apply_index;
        entry_write[l].restart.carr_freq   = handoff_q.carr_freq;
        entry_write[l].restart.code_rate   = handoff_q.code_rate;
      end else begin
        entry_write[l].restart.apply_index = commit_q.apply_index;
        entry_write[l].restart.carr_freq   = commit_q.first.carr_freq;
        entry_write[l].restart.code_rate   = commit_q.first.code_rate;
      end
      // The slot's own copy takes the first config, and a pair's second config has a copy of its
      // own, so a pair commit and a commit of the odd slot never overwrite each other
      if (commit_write && commit_slot_valid && commit_lane == LANE_W'(l)) begin
        entry_write[l].shadow_even_we = !commit_offset[0];
        entry_write[l].shadow_odd_we  = commit_offset[0];
        entry_write[l].pair_shadow_we = commit_q.pair;
      end
      entry_write[l].update_we = update_lane_accepted[l];
      entry_write[l].restart_we = restart_write && restart_slot_valid && restart_lane == LANE_W'(l);
    end
  end

  // Visits between their read cycle and S6, for the stale rule
  logic [STALE_STAGES-1:0] visit_valid;
  logic [STALE_STAGES-1:0][SLOT_W-1:0] visit_offset;
  logic [LANES-1:0][STALE_STAGES-1:0] stale_config;
  logic [LANES-1:0][STALE_STAGES-1:0] stale_restart;
  logic [LANES-1:0][STALE_STAGES-1:0] stale_update;
  logic [LANES-1:0][STALE_STAGES-1:0] hit_config;
  logic [LANES-1:0][STALE_STAGES-1:0] hit_restart;
  logic [LANES-1:0][STALE_STAGES-1:0] hit_update;

  always_comb begin
    visit_valid[0]  = 32'(frame_cycle) < SLOTS_PER_LANE;
    visit_offset[0] = SLOT_W'(frame_cycle);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_valid[STALE_STAGES-1:1]  <= '0;
      visit_offset[STALE_STAGES-1:1] <= '0;
    end else begin
      visit_valid[STALE_STAGES-1:1]  <= visit_valid[STALE_STAGES-2:0];
      visit_offset[STALE_STAGES-1:1] <= visit_offset[STALE_STAGES-2:0];
    end
  end

  // Restart holds: an entry that leaves now is written next cycle, which must not fall on a visit
  // of its slot from its read cycle to S6. Lanes visit in step, so the offset alone decides.
  logic [FRAME_CYCLE_W-1:0] next_frame_cycle;

  assign next_frame_cycle = 32'(frame_cycle) + 1 >= FRAME_CYCLES ? '0 : frame_cycle + 1'b1;

  always_comb begin
    commit_held  = 1'b0;
    restart_held = 1'b0;
    if (32'(next_frame_cycle) < SLOTS_PER_LANE) begin
      commit_held  = commit_offset == SLOT_W'(next_frame_cycle);
      restart_held = handoff_offset == SLOT_W'(next_frame_cycle);
    end
    for (int unsigned j = 0; j < LAST; j++) begin
      if (visit_valid[j] && commit_offset == visit_offset[j]) begin
        commit_held = 1'b1;
      end
      if (visit_valid[j] && handoff_offset == visit_offset[j]) begin
        restart_held = 1'b1;
      end
    end

    // Only a commit with start writes a restart
    commit_held = commit_held && commit_q.start;
  end

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned j = 0; j < STALE_STAGES; j++) begin
        hit_config[l][j] = visit_valid[j] && commit_write && commit_slot_valid &&
            commit_lane == LANE_W'(l) && commit_offset == visit_offset[j];
        hit_restart[l][j] = visit_valid[j] && restart_write && restart_slot_valid &&
            restart_lane == LANE_W'(l) && restart_offset == visit_offset[j];
        hit_update[l][j] = visit_valid[j] && update_lane_accepted[l] &&
            update_offset == visit_offset[j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_config  <= '0;
      stale_restart <= '0;
      stale_update  <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        stale_config[l][0]  <= 1'b0;
        stale_restart[l][0] <= 1'b0;
        stale_update[l][0]  <= 1'b0;
        for (int unsigned j = 1; j < STALE_STAGES; j++) begin
          stale_config[l][j]  <= stale_config[l][j-1] || hit_config[l][j-1];
          stale_restart[l][j] <= stale_restart[l][j-1] || hit_restart[l][j-1];
          stale_update[l][j]  <= stale_update[l][j-1] || hit_update[l][j-1];
        end
      end
    end
  end

  // Generation set-backs
  // A lane that dropped a bad restart entry hands back the generation its dumps carry. A restart
  // written since the visit's read cycle stands, and then nothing is set back.
  logic [LANES-1:0] set_back;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      set_back[l] = flag_update[l].valid && flag_update[l].set_back && !stale_restart[l][LAST] &&
          !hit_restart[l][LAST];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setback <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        setback[l].valid <= set_back[l];
        setback[l].slot <= SLOT_W'(l * SLOTS_PER_LANE + 32'(flag_update[l].offset));
        setback[l].generation <= flag_update[l].generation;
      end
    end
  end

  // Flag registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      role <= '{default: ROLE_OFF};
      run <= '0;
      pending <= '0;
      pair_pending <= '0;
      restart_pending <= '0;
      entry_seq <= '0;
      record_seq <= '0;
      generation <= '0;
    end else begin
      // Lane requests, unless a write has landed since the visit's read cycle
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned o = 0; o < SLOTS_PER_LANE; o++) begin
          if (flag_update[l].valid && flag_update[l].offset == SLOT_W'(o)) begin
            role[l*SLOTS_PER_LANE+o] <= flag_update[l].role;
            run[l*SLOTS_PER_LANE+o]  <= flag_update[l].run;
            if (flag_update[l].clear_pending && !stale_config[l][LAST] && !hit_config[l][LAST]) begin
              pending[l*SLOTS_PER_LANE+o] <= 1'b0;
              pair_pending[l*SLOTS_PER_LANE+o] <= 1'b0;
            end
            if (flag_update[l].clear_restart && !stale_restart[l][LAST] && !hit_restart[l][LAST]) begin
              restart_pending[l*SLOTS_PER_LANE+o] <= 1'b0;
            end
            if (flag_update[l].record_update && !stale_update[l][LAST] && !hit_update[l][LAST]) begin
              record_seq[l*SLOTS_PER_LANE+o] <= entry_seq[l*SLOTS_PER_LANE+o];
            end
            if (set_back[l]) begin
              generation[l*SLOTS_PER_LANE+o] <= flag_update[l].generation;
            end
          end
        end
      end

      // Writes set their flags, and a set wins over a clear in the same cycle
      if (commit_write && commit_slot_valid) begin
        pending[commit_index] <= 1'b1;
        pair_pending[commit_index] <= commit_q.pair;
      end
      if (restart_write && restart_slot_valid) begin
        restart_pending[restart_index] <= 1'b1;
        generation[restart_index] <= restart_generation;
      end
      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (update_write && update_current[i]) begin
          entry_seq[i] <= ~record_seq[i];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      flags[s].role = role[s];
      flags[s].run = run[s];
      flags[s].pending = pending[s];
      flags[s].pair_pending = pair_pending[s];
      flags[s].restart_pending = restart_pending[s];
      flags[s].update_pending = entry_seq[s] != record_seq[s];
      flags[s].generation = generation[s];
    end
  end

  // Status read port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_role <= ROLE_OFF;
      status_generation <= '0;
      status_config_pending <= 1'b0;
      status_restart_pending <= 1'b0;
    end else begin
      status_role <= ROLE_OFF;
      status_generation <= '0;
      status_config_pending <= 1'b0;
      status_restart_pending <= 1'b0;
      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (32'(status_slot) == i) begin
          status_role <= role[i];
          status_generation <= generation[i];
          status_config_pending <= pending[i];
          status_restart_pending <= restart_pending[i];
        end
      end
    end
  end

`ifndef SYNTHESIS
  property p_commit_held;
    @(posedge clk) disable iff (!rst_n) commit_valid && !commit_ready |=> commit_valid && $stable(
        commit
    );
  endproperty
  a_commit_held :
  assume property (p_commit_held);

  property p_restart_held;
    @(posedge clk) disable iff (!rst_n) restart_valid && !restart_ready |=> restart_valid && $stable(
        restart
    );
  endproperty
  a_restart_held :
  assume property (p_restart_held);

  property p_ready_copies;
    @(posedge clk) disable iff (!rst_n) commit_ready == commit_open && restart_ready == restart_open;
  endproperty
  a_ready_copies :
  assert property (p_ready_copies);

  // The notice copy and the commit entry are loaded together
  property p_notice_copy;
    @(posedge clk) disable iff (!rst_n) commit_written_valid |-> commit_notice == commit_q;
  endproperty
  a_notice_copy :
  assert property (p_notice_copy);

  // The decoded update slot matches the entry
  logic [LANE_W-1:0] update_lane_check;
  logic [SLOT_W-1:0] update_offset_check;

  assign update_lane_check   = lane_of(update_slot, SLOTS_PER_LANE);
  assign update_offset_check = offset_of(update_slot, SLOTS_PER_LANE);

  property p_update_decoded;
    @(posedge clk) disable iff (!rst_n) update_write && 32'(update_slot) < SLOTS |->
        update_hit == SLOTS'(1) << update_index && update_lane == update_lane_check &&
        update_offset == update_offset_check;
  endproperty
  a_update_decoded :
  assert property (p_update_decoded);

  property p_update_past_table;
    @(posedge clk) disable iff (!rst_n) update_write && 32'(update_slot) >= SLOTS |-> update_hit == '0;
  endproperty
  a_update_past_table :
  assert property (p_update_past_table);

  property p_one_restart_write;
    @(posedge clk) disable iff (!rst_n) !(handoff_write && commit_write && commit_q.start);
  endproperty
  a_one_restart_write :
  assert property (p_one_restart_write);

  // Every transfer taken is written exactly once: one taken and not yet written is parked or is
  // being written in this cycle
  logic [31:0] commits_taken;
  logic [31:0] commits_written;
  logic [31:0] handoffs_taken;
  logic [31:0] handoffs_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commits_taken <= '0;
      commits_written <= '0;
      handoffs_taken <= '0;
      handoffs_written <= '0;
    end else begin
      commits_taken <= commits_taken + 32'(commit_take);
      commits_written <= commits_written + 32'(commit_write);
      handoffs_taken <= handoffs_taken + 32'(restart_take);
      handoffs_written <= handoffs_written + 32'(handoff_write);
    end
  end

  property p_commit_once;
    @(posedge clk) disable iff (!rst_n)
        commits_taken - commits_written == 32'(commit_parked) + 32'(commit_write);
  endproperty
  a_commit_once :
  assert property (p_commit_once);

  property p_handoff_once;
    @(posedge clk) disable iff (!rst_n)
        handoffs_taken - handoffs_written == 32'(handoff_parked) + 32'(handoff_write);
  endproperty
  a_handoff_once :
  assert property (p_handoff_once);

  // A parked entry keeps its contents until it leaves
  property p_commit_parked_stable;
    @(posedge clk) disable iff (!rst_n) commit_parked && !commit_go |=> commit_parked && $stable(
        commit_q
    );
  endproperty
  a_commit_parked_stable :
  assert property (p_commit_parked_stable);

  property p_handoff_parked_stable;
    @(posedge clk) disable iff (!rst_n) handoff_parked && !handoff_go |=> handoff_parked && $stable(
        handoff_q
    );
  endproperty
  a_handoff_parked_stable :
  assert property (p_handoff_parked_stable);

  // No commit leaves while the job queue holds or its handoff waits to be written
  property p_commit_behind_handoff;
    @(posedge clk) disable iff (!rst_n) commit_write |-> $past(
        !restart_hold && !handoff_parked
    );
  endproperty
  a_commit_behind_handoff :
  assert property (p_commit_behind_handoff);

  // No update is accepted with a generation that has come round. The dumps of a generation's use
  // are all made by the time the generation steps two further, so its present use must begin more
  // than an update's life after that point of its previous use.
  logic [31:0] sample_count;
  logic [31:0] use_began[SLOTS][2**GEN_W];
  logic [31:0] dumps_over[SLOTS][2**GEN_W];
  logic [SLOTS-1:0][2**GEN_W-1:0] dumps_over_known;
  logic [GEN_W-1:0] settled_generation;

  assign settled_generation = restart_generation - GEN_W'(2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_count <= '0;
      dumps_over_known <= '0;
    end else begin
      if (32'(frame_cycle) == FRAME_CYCLES - 1) begin
        sample_count <= sample_count + 1;
      end
      if (step_write) begin
        use_began[restart_index][restart_generation] <= sample_count;
        dumps_over[restart_index][settled_generation] <= sample_count;
        dumps_over_known[restart_index][settled_generation] <= 1'b1;
      end
    end
  end

  property p_update_generation_fresh;
    @(posedge clk) disable iff (!rst_n) update_accepted &&
        dumps_over_known[update_index][update_q.generation] |->
        use_began[update_index][update_q.generation] -
        dumps_over[update_index][update_q.generation] > UPDATE_DELAY;
  endproperty
  a_update_generation_fresh :
  assert property (p_update_generation_fresh);

  // A set-back clears the restart flag of the same visit, and no restart write meets it
  for (genvar l = 0; l < LANES; l++) begin : g_set_back
    property p_set_back_clears;
      @(posedge clk) disable iff (!rst_n) set_back[l] |-> flag_update[l].clear_restart &&
          !(restart_write && restart_lane == LANE_W'(l) && restart_offset == flag_update[l].offset);
    endproperty
    a_set_back_clears :
    assert property (p_set_back_clears);
  end

  // Lane requests come from the visit whose read cycle was six cycles ago
  for (genvar l = 0; l < LANES; l++) begin : g_check
    property p_request_in_step;
      @(posedge clk) disable iff (!rst_n) flag_update[l].valid |->
          visit_valid[STALE_STAGES-1] && flag_update[l].offset == visit_offset[STALE_STAGES-1];
    endproperty
    a_request_in_step :
    assert property (p_request_in_step);
  end

  // A master's slave slot is never a master, and a pair pending flag sits on an even slot
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    if (s % 2 == 1) begin : g_odd
      property p_odd_not_master;
        @(posedge clk) disable iff (!rst_n) role[s] != ROLE_MASTER && !pair_pending[s];
      endproperty
      a_odd_not_master :
      assert property (p_odd_not_master);
    end
  end
`endif

endmodule
