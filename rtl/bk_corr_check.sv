// S1 and S2 of a lane visit: parity of every table word and the due tests of the entries
module bk_corr_check
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    localparam int unsigned STATE_W   = $bits(slot_state_t) + 1,
    localparam int unsigned CONFIG_W  = $bits(bk_slot_cfg_t) + 1,
    localparam int unsigned UPDATE_W  = $bits(update_entry_t) + 1,
    localparam int unsigned RESTART_W = $bits(restart_entry_t) + 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // S1: the visit and its table words
    input  logic                             r1_valid,
    input  logic        [        SLOT_W-1:0] r1_offset,
    input  slot_flags_t                      r1_flags,
    input  bk_role_e                         r1_next_role,
    input  logic        [SAMPLE_INDEX_W-1:0] r1_index,
    input  logic                             r1_blank,
    input  logic                             r1_snap,
    input  bk_iq_t      [   NUM_STREAMS-1:0] r1_stream,
    input  logic        [       STATE_W-1:0] state_rdata,
    input  logic        [      CONFIG_W-1:0] config_rdata,
    input  logic        [      CONFIG_W-1:0] shadow_even_rdata,
    input  logic        [      CONFIG_W-1:0] shadow_odd_rdata,
    input  logic        [      CONFIG_W-1:0] shadow_pair_rdata,
    input  logic        [      UPDATE_W-1:0] update_rdata,
    input  logic        [     RESTART_W-1:0] restart_rdata,
    // S3 register
    output checked_t                         r3
);

  // S1: parity, and the low words of the due tests
  localparam int unsigned LOW_W = 32;
  localparam int unsigned HIGH_W = SAMPLE_INDEX_W - LOW_W;

  checked_t checked;
  slot_state_t state_read;
  bk_slot_cfg_t config_read;
  update_entry_t update_read;
  restart_entry_t restart_read;
  bk_slot_cfg_t own_shadow_read;
  logic [LOW_W:0] update_low;
  logic [LOW_W:0] restart_low;
  logic active1;

  assign state_read = state_rdata[STATE_W-2:0];
  assign config_read = config_rdata[CONFIG_W-2:0];
  assign update_read = update_rdata[UPDATE_W-2:0];
  assign restart_read = restart_rdata[RESTART_W-2:0];
  assign own_shadow_read = r1_offset[0] ? shadow_odd_rdata[CONFIG_W-2:0] :
      shadow_even_rdata[CONFIG_W-2:0];
  assign update_low = {1'b0, r1_index[LOW_W-1:0]} - {1'b0, update_read.apply_index[LOW_W-1:0]};
  assign restart_low = {1'b0, r1_index[LOW_W-1:0]} - {1'b0, restart_read.apply_index[LOW_W-1:0]};
  assign active1 = r1_flags.role != ROLE_OFF;

  always_comb begin
    checked = '0;
    checked.valid = r1_valid;
    checked.offset = r1_offset;
    checked.index = r1_index;
    checked.blank = r1_blank;
    checked.snap = r1_snap;
    checked.stream = r1_stream;
    checked.flags = r1_flags;
    checked.next_role = r1_next_role;
    checked.state = state_read;
    checked.active = config_read;
    checked.own_shadow = own_shadow_read;
    checked.pair_shadow = shadow_pair_rdata[CONFIG_W-2:0];
    checked.update = update_read;
    checked.restart = restart_read;
    checked.state_bad = r1_valid && active1 && ^state_rdata;
    checked.config_bad = r1_valid && active1 && ^config_rdata;
    checked.update_bad = r1_valid && r1_flags.update_pending && ^update_rdata;
    checked.restart_bad = r1_valid && r1_flags.restart_pending && ^restart_rdata;
    // The parity of both own shadow words is formed before the pick, to keep the wide fan-out of
    // the offset bit out of the parity tree
    checked.own_shadow_bad = r1_offset[0] ? ^shadow_odd_rdata : ^shadow_even_rdata;
    checked.pair_shadow_bad = ^shadow_pair_rdata;
    checked.update_current = update_read.generation == r1_flags.generation;
  end

  // S2 register
  checked_t r2;
  logic [LOW_W:0] r2_update_low;
  logic [LOW_W:0] r2_restart_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2 <= '0;
    end else begin
      r2 <= checked;
    end
  end

  always_ff @(posedge clk) begin
    r2_update_low  <= update_low;
    r2_restart_low <= restart_low;
  end

  // S2: high words of the due tests, so each stage has one add
  checked_t due;
  logic [HIGH_W-1:0] update_high;
  logic [HIGH_W-1:0] restart_high;

  assign update_high = r2.index[SAMPLE_INDEX_W-1:LOW_W] - r2.update.apply_index[SAMPLE_INDEX_W-1:LOW_W] -
      HIGH_W'(r2_update_low[LOW_W]);
  assign restart_high = r2.index[SAMPLE_INDEX_W-1:LOW_W] - r2.restart.apply_index[SAMPLE_INDEX_W-1:LOW_W] -
      HIGH_W'(r2_restart_low[LOW_W]);

  // S2: the copy that a parity reload takes. A slave's config always comes from a pair commit,
  // because the slot's own commits are never SLAVE, so a slave reloads from the pair copy.
  logic reload_from_pair;

  assign reload_from_pair = r2.offset[0] && r2.flags.role == ROLE_SLAVE;

  always_comb begin
    due = r2;
    due.reload = reload_from_pair ? r2.pair_shadow : r2.own_shadow;
    due.reload_bad = reload_from_pair ? r2.pair_shadow_bad : r2.own_shadow_bad;
    due.update_due = !update_high[HIGH_W-1];
    due.update_late = update_high != '0 || r2_update_low[LOW_W-1:0] != '0;
    due.late_samples = update_high != '0 || r2_update_low[LOW_W-1:LATE_DETAIL_W] != '0 ? '1 :
        r2_update_low[LATE_DETAIL_W-1:0];
    due.restart_due = !restart_high[HIGH_W-1];
  end

  // S3 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r3 <= '0;
    end else begin
      r3 <= due;
    end
  end

`ifndef SYNTHESIS
  // A stored entry is only checked when its flag says it is in use
  property p_checks_only_in_use;
    @(posedge clk) disable iff (!rst_n)
        (checked.update_bad |-> r1_flags.update_pending) and (checked.restart_bad |-> r1_flags.restart_pending)
        and ((checked.state_bad || checked.config_bad) |-> r1_flags.role != ROLE_OFF);
  endproperty
  a_checks_only_in_use :
  assert property (p_checks_only_in_use);
`endif

endmodule
