// End of a visit: the commits at a dump are decided in S5 and take effect in S6
//
// A slave takes its pair's config in the cycle after its master decided it, and its own commit only
// at a dump of the pair, which it learns from the master one stage ahead. We take every decision
// while the visit is in S5, with its master's registered decisions in S6, so the flags leave S6 from
// registers. A commit whose shadow fails its parity check turns the slot OFF instead, and the config
// leaves with its parity bit.
module bk_corr_end
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    parameter  bk_cfg_t     CFG            = BK_CFG_PRODUCT,
    localparam int unsigned SLOTS_PER_LANE = CFG.slots_per_lane,
    localparam int unsigned ADDR_W         = $clog2(SLOTS_PER_LANE),
    localparam int unsigned CONFIG_W       = $bits(bk_slot_cfg_t) + 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Stage registers come whole, and only the fields of the commits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  visit_t                         r5,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           dump5,
    input  visit_t                         r6,
    input  logic         [REL_PHASE_W-1:0] rel_phase6,
    output visit_t                         visit6,
    output end_info_t                      end6,
    output logic                           dump_here6,
    output logic                           shadow_bad6,
    output flag_update_t                   flag_update,
    output logic                           config_we,
    output logic         [     ADDR_W-1:0] config_waddr,
    output logic         [   CONFIG_W-1:0] config_wdata
);

  function automatic logic runs_on(input bk_role_e role);
    return role == ROLE_SINGLE || role == ROLE_MASTER;
  endfunction

  // S5: decisions
  logic from_master5;
  logic dump_here5;
  logic master_pair_end6;
  logic own_apply5;
  logic pair_apply5;
  bk_role_e own_role5;
  bk_role_e pair_role5;
  bk_role_e end_role5;
  logic end_run5;
  logic shadow_bad5;
  flag_update_t flag_update5;
  logic own_apply6;
  logic pair_apply6;

  assign from_master5 = r5.offset[0] && r6.valid && r6.offset == r5.offset - 1'b1;
  assign dump_here5 = r5.run_slave ? from_master5 && dump_here6 : r5.valid && dump5;
  assign master_pair_end6 = own_apply6 && !r6.own_shadow_bad && r6.pair_pending;
  assign own_apply5 = r5.own_end && dump_here5;
  assign pair_apply5 = from_master5 && master_pair_end6;
  assign own_role5 = r5.own_shadow_bad ? ROLE_OFF : r5.own_shadow.role;
  assign pair_role5 = r5.pair_shadow_bad ? ROLE_OFF : r5.pair_shadow.role;
  assign shadow_bad5 = (own_apply5 && r5.own_shadow_bad) || (pair_apply5 && r5.pair_shadow_bad);

  // The own commit replaces the pair's whole, so its role wins
  always_comb begin
    end_role5 = r5.role;
    end_run5  = r5.run;
    if (own_apply5) begin
      end_role5 = own_role5;
    end else if (pair_apply5) begin
      end_role5 = pair_role5;
    end
    if (own_apply5 || pair_apply5) begin
      end_run5 = r5.run && runs_on(end_role5) && runs_on(r5.role);
    end
  end

  always_comb begin
    flag_update5.valid = r5.valid;
    flag_update5.offset = r5.offset;
    flag_update5.clear_pending = r5.clear_pending || own_apply5;
    flag_update5.clear_restart = r5.clear_restart;
    flag_update5.record_update = r5.record_update;
    flag_update5.role = end_role5;
    flag_update5.run = end_run5;
    flag_update5.set_back = r5.set_back;
    flag_update5.generation = r5.st.generation;
  end

  // Flags leave S6 from these registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_here6  <= 1'b0;
      own_apply6  <= 1'b0;
      pair_apply6 <= 1'b0;
      shadow_bad6 <= 1'b0;
      flag_update <= '0;
    end else begin
      dump_here6  <= dump_here5;
      own_apply6  <= own_apply5;
      pair_apply6 <= pair_apply5;
      shadow_bad6 <= r5.valid && shadow_bad5;
      flag_update <= flag_update5;
    end
  end

  // S6: config and state changes
  bk_slot_cfg_t end_cfg6;

  always_comb begin
    visit6 = r6;
    visit6.pair_end = master_pair_end6;
    if (r6.run_slave) begin
      visit6.st.rel_phase = rel_phase6;
    end

    end_cfg6 = r6.cfg;
    if (flag_update.role == ROLE_OFF) begin
      end_cfg6 = '0;
    end else if (own_apply6) begin
      end_cfg6 = r6.own_shadow;
    end else if (pair_apply6) begin
      end_cfg6 = r6.pair_shadow;
    end

    end6 = '0;
    if (own_apply6 || pair_apply6) begin
      end6.rel_freq = end_cfg6.rel_freq;
      unique case (flag_update.role)
        ROLE_OFF: begin
          end6.zero = 1'b1;
        end
        ROLE_SLAVE: begin
          end6.slave_init = r6.role != ROLE_SLAVE;
        end
        default: begin
          end6.zero = !runs_on(r6.role);
        end
      endcase
    end
  end

  // The parity of each candidate config is taken in parts in S5 and picked in S6, because the role
  // test that selects the config drives the whole word and a whole tree after it missed the clock.
  // S5 leaves the configs of the visit unchanged.
  localparam int unsigned CONFIG_PARTS = ($bits(bk_slot_cfg_t) + PARITY_PART_W - 1) / PARITY_PART_W;

  logic [CONFIG_PARTS-1:0] cfg_parts6;
  logic [CONFIG_PARTS-1:0] own_parts6;
  logic [CONFIG_PARTS-1:0] pair_parts6;
  logic end_parity6;

  always_ff @(posedge clk) begin
    cfg_parts6  <= CONFIG_PARTS'(part_parity(PARITY_WORD_W'(r5.cfg)));
    own_parts6  <= CONFIG_PARTS'(part_parity(PARITY_WORD_W'(r5.own_shadow)));
    pair_parts6 <= CONFIG_PARTS'(part_parity(PARITY_WORD_W'(r5.pair_shadow)));
  end

  always_comb begin
    end_parity6 = ^cfg_parts6;
    if (flag_update.role == ROLE_OFF) begin
      end_parity6 = 1'b0;
    end else if (own_apply6) begin
      end_parity6 = ^own_parts6;
    end else if (pair_apply6) begin
      end_parity6 = ^pair_parts6;
    end
  end

  assign config_we = r6.valid;
  assign config_waddr = ADDR_W'(r6.offset);
  assign config_wdata = {end_parity6, end_cfg6};

`ifndef SYNTHESIS
  // The registered flags belong to the visit in S6
  property p_flags_follow_visit;
    @(posedge clk) disable iff (!rst_n)
        flag_update.valid == r6.valid && flag_update.offset == r6.offset &&
        flag_update.generation == r6.st.generation;
  endproperty
  a_flags_follow_visit :
  assert property (p_flags_follow_visit);

  property p_config_parity;
    @(posedge clk) disable iff (!rst_n) r6.valid |-> end_parity6 == ^end_cfg6;
  endproperty
  a_config_parity :
  assert property (p_config_parity);

  // A role that a commit sets is the role of the config written with it
  property p_role_is_written;
    @(posedge clk) disable iff (!rst_n) r6.valid && (own_apply6 || pair_apply6) &&
        flag_update.role != ROLE_OFF |-> end_cfg6.role == flag_update.role;
  endproperty
  a_role_is_written :
  assert property (p_role_is_written);

  // Only a dump applies a slot's own commit
  property p_own_apply_at_dump;
    @(posedge clk) disable iff (!rst_n) own_apply6 |-> dump_here6 && r6.own_end;
  endproperty
  a_own_apply_at_dump :
  assert property (p_own_apply_at_dump);
`endif

endmodule
