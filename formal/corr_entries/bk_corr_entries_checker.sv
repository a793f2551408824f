// Simulation form of the lane entry proof, bound into bk_corr_lane
module bk_corr_entries_checker
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    parameter int unsigned SLOTS_PER_LANE = 4,
    parameter int unsigned CONFIG_W = $bits(bk_slot_cfg_t) + 1
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input slot_flags_t  [        SLOTS_PER_LANE-1:0] flags,
    input entry_write_t                              entry_write,
    input logic                                      config_we,
    input logic         [$clog2(SLOTS_PER_LANE)-1:0] config_waddr,
    input logic         [              CONFIG_W-1:0] config_wdata,
    input visit_t                                    r4,
    input dump_info_t                                r7_dump,
    input flag_update_t                              flag_update
);

  localparam int unsigned SLOTS = SLOTS_PER_LANE;
  localparam int unsigned ADDR_W = $clog2(SLOTS);
  localparam int unsigned AGE_W = 5;
  localparam int unsigned READ_TO_S4 = 4;
  localparam int unsigned READ_TO_S6 = 7;

  // Entry writes land one cycle after their transfer
  logic [SLOTS-1:0] restart_write;
  logic [SLOTS-1:0] update_write;
  logic [SLOTS-1:0] own_commit_write;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      restart_write[s] = entry_write.restart_we && 32'(entry_write.restart_offset) == s;
      update_write[s] = entry_write.update_we && 32'(entry_write.update_offset) == s;
      own_commit_write[s] = 32'(entry_write.shadow_addr) == s / 2 && (s % 2 == 0 ?
          entry_write.shadow_even_we : entry_write.shadow_odd_we);
    end
  end

  // Restarts, generations and stored updates per slot, as the next read cycle sees them
  logic [SLOTS-1:0][AGE_W-1:0] restart_age;
  logic [SLOTS-1:0][GEN_W-1:0] generation;
  logic [SLOTS-1:0][4:0] stored;
  logic [SLOTS-1:0] stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_age <= '1;
      generation <= '0;
      stored <= '0;
      stale <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        // A restart that replaces a pending one keeps its generation
        if (restart_write[s]) begin
          restart_age[s] <= AGE_W'(1);
          generation[s]  <= generation[s] + GEN_W'(!flags[s].restart_pending);
        end else if (restart_age[s] != '1) begin
          restart_age[s] <= restart_age[s] + 1'b1;
        end
        if (update_write[s]) begin
          stored[s] <= stored[s] + 1'b1;
          stale[s]  <= restart_write[s];
        end else if (restart_write[s]) begin
          stale[s] <= 1'b1;
        end
      end
    end
  end

  typedef struct packed {
    logic [GEN_W-1:0] generation;
    logic [4:0] stored;
    logic stale;
  } seen_t;

  seen_t [SLOTS-1:0] seen_now;
  seen_t [READ_TO_S4-1:0][SLOTS-1:0] seen_line;
  seen_t visit_seen;
  logic [ADDR_W-1:0] visit_slot;
  logic [SLOTS-1:0][4:0] consumed;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      seen_now[s] = '{generation: generation[s], stored: stored[s], stale: stale[s]};
    end
  end

  always_ff @(posedge clk) begin
    seen_line <= {seen_line[READ_TO_S4-2:0], seen_now};
  end

  assign visit_slot = ADDR_W'(r4.offset);
  assign visit_seen = seen_line[READ_TO_S4-1][visit_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumed <= '0;
    end else if (r4.valid && r4.record_update) begin
      consumed[visit_slot] <= visit_seen.stored;
    end
  end

  // Flags one cycle back
  logic [SLOTS-1:0] restart_pending_before;
  logic [SLOTS-1:0] pending_before;
  logic [SLOTS-1:0] pending_now;
  logic [SLOTS-1:0] pair_now;
  logic [SLOTS-1:0] own_commit_before;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      pending_now[s] = flags[s].pending;
      pair_now[s] = flags[s].pending && flags[s].pair_pending;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending_before <= '0;
      pending_before <= '0;
      own_commit_before <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        restart_pending_before[s] <= flags[s].restart_pending;
      end
      pending_before <= pending_now;
      own_commit_before <= own_commit_write;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    // A restart is never lost: it shows as pending at once, and its flag clears only in a visit
    // whose read cycle came after its write
    a_restart_pending_while_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        restart_age[s] == AGE_W'(1) |-> flags[s].restart_pending);

    a_restart_cleared_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        restart_pending_before[s] && !flags[s].restart_pending |->
        restart_age[s] >= AGE_W'(READ_TO_S6 + 1));

    // A pending flag rises only after a commit to its slot
    a_pending_from_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pending_before[s] && flags[s].pending |-> own_commit_before[s]);
  end

  // A restart applies with the generation of the last restart written before the visit
  a_restart_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      r4.valid && r4.fill |-> r4.st.generation == visit_seen.generation);

  // No update stored before a restart applies after it
  a_update_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      r4.valid && r4.update_applied |-> !visit_seen.stale);

  // Each stored update is used at most once
  a_update_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      r4.valid && r4.update_applied |-> visit_seen.stored != consumed[visit_slot]);

  // Active configs as written, the pair shadows a master reads and the odd shadows a slave reads
  bk_slot_cfg_t [SLOTS-1:0] active;
  logic [SLOTS-1:0] active_known;
  bk_slot_cfg_t [SLOTS/2-1:0] pair_shadow;
  bk_slot_cfg_t [SLOTS/2-1:0] odd_shadow;
  bk_slot_cfg_t [READ_TO_S6-1:0][SLOTS/2-1:0] pair_shadow_line;
  bk_slot_cfg_t [READ_TO_S6-1:0][SLOTS/2-1:0] odd_shadow_line;
  bk_slot_cfg_t config_data;
  logic [READ_TO_S6-2:0][SLOTS-1:0] pending_line;
  logic [READ_TO_S6-2:0][SLOTS-1:0] pair_line;

  assign config_data = bk_slot_cfg_t'(config_wdata[CONFIG_W-2:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_known <= '0;
    end else if (config_we) begin
      active_known[config_waddr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (config_we) begin
      active[config_waddr] <= config_data;
    end
    if (entry_write.pair_shadow_we) begin
      pair_shadow[entry_write.shadow_addr] <= entry_write.pair_shadow;
    end
    if (entry_write.shadow_odd_we) begin
      odd_shadow[entry_write.shadow_addr] <= entry_write.own_shadow;
    end
    pair_shadow_line <= {pair_shadow_line[READ_TO_S6-2:0], pair_shadow};
    odd_shadow_line <= {odd_shadow_line[READ_TO_S6-2:0], odd_shadow};
    pending_line <= {pending_line[READ_TO_S6-3:0], pending_now};
    pair_line <= {pair_line[READ_TO_S6-3:0], pair_now};
  end

  // A config changes only in a visit that saw a commit of its own, or of its pair for an odd slot
  logic config_change;
  logic master_pair_read;
  logic master_change_before;
  logic [ADDR_W-1:0] master_slot;
  logic pair_applied;
  logic [ADDR_W-1:0] slave_slot;

  assign config_change = config_we && active_known[config_waddr] &&
      config_data != active[config_waddr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      master_pair_read <= 1'b0;
      master_change_before <= 1'b0;
      master_slot <= '0;
    end else begin
      master_pair_read <= config_we && !config_waddr[0] && pair_line[READ_TO_S6-2][config_waddr];
      master_change_before <= config_change;
      master_slot <= config_waddr;
    end
  end

  assign slave_slot = master_slot | ADDR_W'(1);
  assign pair_applied = master_pair_read &&
      (master_change_before || (pending_before[master_slot] && !flags[master_slot].pending));

  a_change_has_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      config_change |-> pending_line[READ_TO_S6-2][config_waddr] ||
      (config_waddr[0] && master_pair_read && config_waddr == slave_slot));

  // The slave takes the pair shadow of the master's read cycle in the frame in which its master
  // applies, unless its own commit applies in the same visit and it ends on that, the odd shadow of
  // its own read cycle
  logic own_applied;

  assign own_applied = flag_update.valid && flag_update.offset == SLOT_W'(slave_slot) &&
      flag_update.clear_pending;

  function automatic bk_slot_cfg_t as_written(input bk_slot_cfg_t slot_config);
    return slot_config.role == ROLE_OFF ? '0 : slot_config;
  endfunction

  a_pair_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_applied |-> config_we && config_waddr == slave_slot &&
      (config_data == as_written(
      pair_shadow_line[READ_TO_S6-1][master_slot/2]
  ) || own_applied && config_data == as_written(
      odd_shadow_line[READ_TO_S6-2][master_slot/2]
  )));

  // Counts for the benches, which check that the properties were exercised
  logic [31:0] updates_applied;
  logic [31:0] stale_dropped;
  logic [31:0] restarts_applied;
  logic [31:0] pairs_applied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      updates_applied <= '0;
      stale_dropped <= '0;
      restarts_applied <= '0;
      pairs_applied <= '0;
    end else begin
      updates_applied <= updates_applied + 32'(r4.valid && r4.update_applied);
      stale_dropped <= stale_dropped + 32'(r4.valid && r4.record_update && !r4.update_applied &&
          visit_seen.stale);
      restarts_applied <= restarts_applied + 32'(r4.valid && r4.fill);
      pairs_applied <= pairs_applied + 32'(pair_applied);
    end
  end

  // Reachability
  c_update_applied :
  cover property (@(posedge clk) disable iff (!rst_n) r4.valid && r4.update_applied);

  c_stale_update_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      r4.valid && r4.record_update && !r4.update_applied && visit_seen.stale);

  c_restart_applied :
  cover property (@(posedge clk) disable iff (!rst_n) r4.valid && r4.fill);

  c_pair_at_dump :
  cover property (@(posedge clk) disable iff (!rst_n) pair_applied && r7_dump.dump);

  c_pair_at_once :
  cover property (@(posedge clk) disable iff (!rst_n) pair_applied && !r7_dump.dump);

endmodule
