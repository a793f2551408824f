// S3 of a lane visit: parity consequences, commits, restarts and loop updates
//
// We take the checked tables of one visit and decide, in the order of the tracking specification,
// which config the sample runs with, whether a restart or an update applies, and what state the NCOs
// start from. A slave reads its master's decisions from the stage ahead, because the master was
// visited one cycle earlier.
module bk_corr_apply
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    parameter type sec_entry_t = bk_sec_entry_t
) (
    input  sec_entry_t    [NUM_SEC_ENTRIES-1:0] sec_table,
    input  checked_t                            checked,
    // Only the master's forwarded decisions are read, not its whole visit
    /* verilator lint_off UNUSEDSIGNAL */
    input  visit_t                              master,
    /* verilator lint_on UNUSEDSIGNAL */
    output visit_t                              visit,
    output visit_events_t                       events
);

  typedef struct packed {
    bk_slot_cfg_t cfg;
    logic [SEC_LEN_W:0] sec_length;
    bk_role_e role;
    logic run;
    logic zero;
    logic slave_init;
  } applied_t;

  // Role change rules of a config apply
  function automatic applied_t apply_config(input applied_t now, input bk_slot_cfg_t next,
                                            input logic [SEC_LEN_W:0] next_sec_length);
    applied_t result;
    result = now;
    result.cfg = next;
    result.sec_length = next_sec_length;
    result.role = next.role;
    unique case (next.role)
      ROLE_OFF: begin
        result.run = 1'b0;
        result.zero = 1'b1;
        result.slave_init = 1'b0;
      end
      ROLE_SLAVE: begin
        result.run = 1'b0;
        if (now.role != ROLE_SLAVE) begin
          result.slave_init = 1'b1;
        end
      end
      default: begin
        if (now.role == ROLE_OFF || now.role == ROLE_SLAVE) begin
          result.run  = 1'b0;
          result.zero = 1'b1;
        end
      end
    endcase
    return result;
  endfunction

  function automatic applied_t turn_off(input applied_t now);
    applied_t result;
    result = now;
    result.cfg.role = ROLE_OFF;
    result.role = ROLE_OFF;
    result.run = 1'b0;
    result.zero = 1'b1;
    result.slave_init = 1'b0;
    return result;
  endfunction

  function automatic logic is_code_role(input bk_role_e role);
    return role == ROLE_SINGLE || role == ROLE_MASTER;
  endfunction

  logic from_master;
  logic master_running;
  logic any_bad;
  logic restart_applies;
  logic idle_now;
  logic own_now;
  logic [PERIODS_W:0] periods_target;
  logic [PERIODS_W:0] periods_sum;
  logic [SEC_LEN_W:0] sec_length;
  logic [SEC_LEN_W:0] sec_sum;
  applied_t slot;
  slot_state_t st;

  // Secondary-code lengths of the four configs a visit can end up with, looked up from the registers
  // beside the decisions, because a lookup behind the config pick was late into the adjust
  logic [SEC_LEN_W:0] active_sec_length;
  logic [SEC_LEN_W:0] reload_sec_length;
  logic [SEC_LEN_W:0] own_sec_length;
  logic [SEC_LEN_W:0] pair_sec_length;

  assign active_sec_length = {1'b0, sec_table[checked.active.sec_index].length};
  assign reload_sec_length = {1'b0, sec_table[checked.reload.sec_index].length};
  assign own_sec_length = {1'b0, sec_table[checked.own_shadow.sec_index].length};
  assign pair_sec_length = {1'b0, sec_table[master.pair_shadow.sec_index].length};

  assign from_master = checked.from_master;
  assign master_running = from_master && master.run_code && master.role == ROLE_MASTER;
  assign any_bad = checked.state_bad || checked.config_bad || checked.update_bad || checked.restart_bad;
  assign restart_applies = checked.flags.restart_pending && checked.restart_due && !checked.restart_bad;

  always_comb begin
    visit = '0;
    events = '0;
    visit.valid = checked.valid;
    visit.offset = checked.offset;
    visit.index = checked.index;
    visit.blank = checked.blank;
    visit.snap = checked.snap;

    slot.cfg = checked.active;
    slot.sec_length = active_sec_length;
    slot.role = checked.flags.role;
    slot.run = checked.flags.run;
    slot.zero = checked.flags.role == ROLE_OFF;
    slot.slave_init = 1'b0;
    st = checked.state;

    // Parity: reload the active config from its shadow copy, or turn the slot off
    if (any_bad) begin
      events.state_parity = 1'b1;
      if (checked.state_bad) begin
        events.table_id = TABLE_STATE;
      end else if (checked.config_bad) begin
        events.table_id = TABLE_CONFIG;
      end else if (checked.update_bad) begin
        events.table_id = TABLE_UPDATE;
      end else begin
        events.table_id = TABLE_RESTART;
      end
      if (checked.reload_bad) begin
        events.shadow_bad = 1'b1;
        slot = turn_off(slot);
      end else begin
        slot = apply_config(slot, checked.reload, reload_sec_length);
      end
    end

    // Pair commit that the master applied at once
    if (from_master && master.pair_now) begin
      if (master.pair_shadow_bad) begin
        events.state_parity = 1'b1;
        events.shadow_bad = 1'b1;
        events.table_id = any_bad ? events.table_id : TABLE_SHADOW;
        slot = turn_off(slot);
      end else begin
        slot = apply_config(slot, master.pair_shadow, pair_sec_length);
      end
    end

    // Own commit at once: OFF, idle, or ahead of a restart
    // A due restart takes the commit first whatever the role, running slave included, so a start
    // committed to a slave's own slot makes it a single at the restart sample.
    idle_now = slot.role == ROLE_OFF || (is_code_role(slot.role) && !slot.run) ||
        (slot.role == ROLE_SLAVE && !master_running);
    own_now = checked.flags.pending && (idle_now || restart_applies);
    if (own_now) begin
      visit.clear_pending = 1'b1;
      if (checked.own_shadow_bad) begin
        events.state_parity = 1'b1;
        events.shadow_bad = 1'b1;
        events.table_id = any_bad ? events.table_id : TABLE_SHADOW;
        slot = turn_off(slot);
      end else begin
        slot = apply_config(slot, checked.own_shadow, own_sec_length);
        visit.pair_now = checked.flags.pair_pending && !checked.offset[0];
      end
    end
    visit.own_end = checked.flags.pending && !own_now && slot.role != ROLE_OFF;
    visit.pair_pending = checked.flags.pair_pending && !checked.offset[0];

    visit.zeroed = slot.zero;
    if (slot.zero) begin
      st = '0;
    end

    // Restart
    if (checked.flags.restart_pending && (checked.restart_due || checked.restart_bad)) begin
      visit.clear_restart = 1'b1;
      if (restart_applies && is_code_role(slot.role)) begin
        slot.run = 1'b1;
        visit.fill = 1'b1;
        st.carr_freq = checked.restart.carr_freq;
        st.code_rate = checked.restart.code_rate;
        st.chip = '0;
        st.chip_frac = '0;
        st.window = '0;
        st.periods_done = '0;
        st.periods_integrated = '0;
        st.samples = '0;
        st.sec_count = '0;
        st.sec_sync = 1'b0;
        st.full_periods = 1'b0;
        st.acc = '0;
        st.generation = checked.restart.generation;
        st.degraded = 1'b0;
        st.restarted = 1'b1;
      end
    end

    // Loop update
    periods_target = '0;
    periods_sum = '0;
    sec_length = slot.sec_length;
    sec_sum = '0;
    if (checked.flags.update_pending) begin
      if (checked.update_bad) begin
        visit.record_update = 1'b1;
      end else if (!(is_code_role(slot.role) && slot.run)) begin
        visit.record_update = 1'b1;
        events.discard = 1'b1;
      end else if (checked.update_due) begin
        visit.record_update = 1'b1;
        if (!checked.update_current) begin
          events.discard = 1'b1;
        end else begin
          visit.update_applied = 1'b1;
          visit.update_rel_freq = checked.update.rel_freq;
          visit.rel_step = checked.update.rel_phase_step;
          events.late = checked.update_late;
          events.late_samples = checked.late_samples;
          st.carr_freq = checked.update.carr_freq;
          st.code_rate = checked.update.code_rate;
          // The adjust moves periods_done, which decides the dump, and leaves periods_integrated,
          // which the dump reports
          periods_target = checked.update.full_periods ? {1'b0, slot.cfg.periods} : (PERIODS_W + 1)'(1);
          periods_sum = {1'b0, st.periods_done} + {1'b0, checked.update.epoch_adjust};
          if (periods_sum >= periods_target) begin
            periods_sum = periods_sum - periods_target;
          end
          st.periods_done = periods_sum > (PERIODS_W + 1)'(PERIODS_MAX) ? PERIODS_W'(PERIODS_MAX) :
              periods_sum[PERIODS_W-1:0];
          sec_sum = {1'b0, st.sec_count} + {1'b0, checked.update.sec_adjust};
          if (sec_sum >= sec_length) begin
            sec_sum = sec_sum - sec_length;
          end
          st.sec_count = sec_sum[SEC_LEN_W-1:0];
          st.sec_sync = checked.update.sec_sync;
          st.full_periods = checked.update.full_periods;
        end
      end
    end

    // Slave: runs beside a running master, initialized when the master restarts
    visit.run_slave = slot.role == ROLE_SLAVE && master_running;
    visit.hold = slot.role == ROLE_SLAVE && !master_running;
    if (slot.role == ROLE_SLAVE) begin
      if (slot.slave_init || (master_running && master.fill)) begin
        st = '0;
        st.rel_freq = slot.cfg.rel_freq;
        st.restarted = 1'b1;
      end
      if (visit.hold) begin
        st.restarted = 1'b1;
      end
      if (visit.run_slave && master.update_applied) begin
        st.rel_freq = master.update_rel_freq;
        visit.rel_step = master.rel_step;
      end
    end

    visit.run_code = is_code_role(slot.role) && slot.run;
    if (!visit.run_code && !visit.run_slave && !visit.hold) begin
      st = '0;
    end

    // A bad state word takes the generation it must hold, one behind the current one while a restart
    // is pending, because a flipped generation would hide every update and request of the slot. A
    // flipped mark must not pass for a restart either, so the mark is cleared.
    if (checked.state_bad && visit.run_code && !visit.fill) begin
      st.generation = checked.flags.restart_pending ? checked.flags.generation - 1'b1 :
          checked.flags.generation;
      st.restarted = 1'b0;
    end

    // A marked master's running slave is always marked, because the master's restart initialized it
    if (checked.state_bad && visit.run_slave && master.st.restarted) begin
      st.restarted = 1'b1;
    end

    // A bad restart entry of a running slot never applies, so the slot's current generation, which
    // the write stepped, goes back to the one in the state that its dumps carry
    visit.set_back = checked.flags.restart_pending && checked.restart_bad && visit.run_code;
    if (any_bad && (visit.run_code || visit.run_slave)) begin
      st.degraded = 1'b1;
    end

    visit.role = slot.role;
    visit.run = visit.run_code;
    visit.cfg = slot.cfg;
    visit.st = st;
    visit.pair = slot.role == ROLE_MASTER && checked.next_role == ROLE_SLAVE;
    visit.sample = checked.stream[{slot.cfg.antenna, slot.cfg.band}];
    visit.own_shadow = checked.own_shadow;
    visit.own_shadow_bad = checked.own_shadow_bad;
    if (checked.offset[0]) begin
      visit.pair_shadow = master.pair_shadow;
      visit.pair_shadow_bad = master.pair_shadow_bad;
    end else begin
      visit.pair_shadow = checked.pair_shadow;
      visit.pair_shadow_bad = checked.pair_shadow_bad;
    end
  end

`ifndef SYNTHESIS
  // A visit runs as exactly one kind, and a slave runs only beside a running master
  always_comb begin
    if (checked.valid) begin
      assert (!(visit.run_code && visit.run_slave));
      assert (!visit.run_slave || master_running);
      assert ($isunknown(
          sec_table[slot.cfg.sec_index].length
      ) || sec_length == {1'b0, sec_table[slot.cfg.sec_index].length});
      assert (!visit.fill || visit.run_code);
      assert (!visit.update_applied || visit.run_code);
      assert (!visit.set_back || st.generation + 1'b1 == checked.flags.generation);
      assert (!visit.run_code || visit.fill || st.generation ==
              checked.flags.generation - GEN_W'(checked.flags.restart_pending));
    end
  end
`endif

endmodule
