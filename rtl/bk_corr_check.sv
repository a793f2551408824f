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

  // S1: the differences of the due tests
  localparam int unsigned LOW_W = 32;
  localparam int unsigned HALF_W = LOW_W / 2;
  localparam int unsigned HIGH_W = SAMPLE_INDEX_W - LOW_W;
  localparam int unsigned STATE_PARTS = (STATE_W + PARITY_PART_W - 1) / PARITY_PART_W;
  localparam int unsigned CONFIG_PARTS = (CONFIG_W + PARITY_PART_W - 1) / PARITY_PART_W;
  localparam int unsigned UPDATE_PARTS = (UPDATE_W + PARITY_PART_W - 1) / PARITY_PART_W;
  localparam int unsigned RESTART_PARTS = (RESTART_W + PARITY_PART_W - 1) / PARITY_PART_W;

  if (LATE_DETAIL_W != HALF_W) begin : g_bad_widths
    $error("bk_corr_check needs LATE_DETAIL_W equal to half the low word");
  end

  if (STATE_W > PARITY_WORD_W) begin : g_bad_state_width
    $error("bk_corr_check needs the state word within PARITY_WORD_W");
  end

  checked_t checked;
  slot_state_t state_read;
  bk_slot_cfg_t config_read;
  update_entry_t update_read;
  restart_entry_t restart_read;
  bk_slot_cfg_t own_shadow_read;
  logic [HALF_W:0] update_low;
  logic [HALF_W:0] update_middle;
  logic [HIGH_W-1:0] update_high_plain;
  logic [HIGH_W-1:0] update_high_borrowed;
  // Only the borrow of the restart's low word and the signs of its high word are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HALF_W:0] restart_low;
  logic [HIGH_W-1:0] restart_high_plain;
  logic [HIGH_W-1:0] restart_high_borrowed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HALF_W:0] restart_middle;

  assign state_read = state_rdata[STATE_W-2:0];
  assign config_read = config_rdata[CONFIG_W-2:0];
  assign update_read = update_rdata[UPDATE_W-2:0];
  assign restart_read = restart_rdata[RESTART_W-2:0];
  assign own_shadow_read = r1_offset[0] ? shadow_odd_rdata[CONFIG_W-2:0] :
      shadow_even_rdata[CONFIG_W-2:0];
  // Each 16-bit part is subtracted on its own, the high word both with and without a borrow, and S2
  // joins the borrows and picks. Synthesis turned a carry select over the table read into a ripple.
  assign update_low = {1'b0, r1_index[HALF_W-1:0]} - {1'b0, update_read.apply_index[HALF_W-1:0]};
  assign update_middle = {1'b0, r1_index[LOW_W-1:HALF_W]} -
      {1'b0, update_read.apply_index[LOW_W-1:HALF_W]};
  assign update_high_plain = r1_index[SAMPLE_INDEX_W-1:LOW_W] -
      update_read.apply_index[SAMPLE_INDEX_W-1:LOW_W];
  assign update_high_borrowed = r1_index[SAMPLE_INDEX_W-1:LOW_W] +
      ~update_read.apply_index[SAMPLE_INDEX_W-1:LOW_W];
  assign restart_low = {1'b0, r1_index[HALF_W-1:0]} - {1'b0, restart_read.apply_index[HALF_W-1:0]};
  assign restart_middle = {1'b0, r1_index[LOW_W-1:HALF_W]} -
      {1'b0, restart_read.apply_index[LOW_W-1:HALF_W]};
  assign restart_high_plain = r1_index[SAMPLE_INDEX_W-1:LOW_W] -
      restart_read.apply_index[SAMPLE_INDEX_W-1:LOW_W];
  assign restart_high_borrowed = r1_index[SAMPLE_INDEX_W-1:LOW_W] +
      ~restart_read.apply_index[SAMPLE_INDEX_W-1:LOW_W];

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
    // The parity of both own shadow words is formed before the pick, to keep the wide fan-out of
    // the offset bit out of the parity tree
    checked.own_shadow_bad = r1_offset[0] ? ^shadow_odd_rdata : ^shadow_even_rdata;
    checked.pair_shadow_bad = ^shadow_pair_rdata;
    checked.update_current = update_read.generation == r1_flags.generation;
  end

  // S2 register
  checked_t r2;
  logic [HALF_W:0] r2_update_low;
  logic [HALF_W:0] r2_update_middle;
  logic [HIGH_W-1:0] r2_update_high_plain;
  logic [HIGH_W-1:0] r2_update_high_borrowed;
  logic r2_restart_low_borrow;
  logic [HALF_W:0] r2_restart_middle;
  logic r2_restart_plain_sign;
  logic r2_restart_borrowed_sign;
  logic [STATE_PARTS-1:0] r2_state_parts;
  logic [CONFIG_PARTS-1:0] r2_config_parts;
  logic [UPDATE_PARTS-1:0] r2_update_parts;
  logic [RESTART_PARTS-1:0] r2_restart_parts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2 <= '0;
    end else begin
      r2 <= checked;
    end
  end

  always_ff @(posedge clk) begin
    r2_update_low <= update_low;
    r2_update_middle <= update_middle;
    r2_update_high_plain <= update_high_plain;
    r2_update_high_borrowed <= update_high_borrowed;
    r2_restart_low_borrow <= restart_low[HALF_W];
    r2_restart_middle <= restart_middle;
    r2_restart_plain_sign <= restart_high_plain[HIGH_W-1];
    r2_restart_borrowed_sign <= restart_high_borrowed[HIGH_W-1];
    r2_state_parts <= STATE_PARTS'(part_parity(PARITY_WORD_W'(state_rdata)));
    r2_config_parts <= CONFIG_PARTS'(part_parity(PARITY_WORD_W'(config_rdata)));
    r2_update_parts <= UPDATE_PARTS'(part_parity(PARITY_WORD_W'(update_rdata)));
    r2_restart_parts <= RESTART_PARTS'(part_parity(PARITY_WORD_W'(restart_rdata)));
  end

  // S2: borrows of the low words, which pick the high words of the due tests. A middle difference of
  // zero passes the low borrow on, and the middle word of the result is zero when the middle
  // difference equals that borrow.
  checked_t due;
  logic update_borrow;
  logic restart_borrow;
  logic update_middle_zero;
  logic [HIGH_W-1:0] update_high;
  logic restart_negative;

  assign update_borrow = r2_update_middle[HALF_W] ||
      (r2_update_low[HALF_W] && r2_update_middle[HALF_W-1:0] == '0);
  assign restart_borrow = r2_restart_middle[HALF_W] ||
      (r2_restart_low_borrow && r2_restart_middle[HALF_W-1:0] == '0);
  assign update_middle_zero = r2_update_middle[HALF_W-1:0] == HALF_W'(r2_update_low[HALF_W]);
  assign update_high = update_borrow ? r2_update_high_borrowed : r2_update_high_plain;
  assign restart_negative = restart_borrow ? r2_restart_borrowed_sign : r2_restart_plain_sign;

  // S2: parity of the state, config, update and restart words, joined from the parts that S1 took,
  // because a whole tree behind the table reads missed the clock in either stage
  logic active2;

  assign active2 = r2.flags.role != ROLE_OFF;

  // S2: the copy that a parity reload takes. A slave's config always comes from a pair commit,
  // because the slot's own commits are never SLAVE, so a slave reloads from the pair copy.
  logic reload_from_pair;

  assign reload_from_pair = r2.offset[0] && r2.flags.role == ROLE_SLAVE;

  // S2: whether the visit now in S3, which is in S4 when this one applies, is this slot's master.
  // S3 reads the flag and does not compare the offsets behind its widely loaded valid bit.
  logic from_master;

  assign from_master = r2.offset[0] && r3.valid && r3.offset == r2.offset - 1'b1;

  always_comb begin
    due = r2;
    due.reload = reload_from_pair ? r2.pair_shadow : r2.own_shadow;
    due.reload_bad = reload_from_pair ? r2.pair_shadow_bad : r2.own_shadow_bad;
    due.update_due = !update_high[HIGH_W-1];
    due.update_late = update_high != '0 || !update_middle_zero || r2_update_low[HALF_W-1:0] != '0;
    due.late_samples = update_high != '0 || !update_middle_zero ? '1 : r2_update_low[HALF_W-1:0];
    due.restart_due = !restart_negative;
    due.from_master = from_master;
    due.state_bad = r2.valid && active2 && ^r2_state_parts;
    due.config_bad = r2.valid && active2 && ^r2_config_parts;
    due.update_bad = r2.valid && r2.flags.update_pending && ^r2_update_parts;
    due.restart_bad = r2.valid && r2.flags.restart_pending && ^r2_restart_parts;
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
  // The joined words equal the plain differences
  // Only the high words of the whole differences are compared
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SAMPLE_INDEX_W-1:0] update_whole;
  logic [SAMPLE_INDEX_W-1:0] restart_whole;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOW_W:0] update_plain;
  logic [LOW_W:0] restart_plain;

  assign update_whole  = r2.index - r2.update.apply_index;
  assign restart_whole = r2.index - r2.restart.apply_index;
  assign update_plain  = {1'b0, r2.index[LOW_W-1:0]} - {1'b0, r2.update.apply_index[LOW_W-1:0]};
  assign restart_plain = {1'b0, r2.index[LOW_W-1:0]} - {1'b0, r2.restart.apply_index[LOW_W-1:0]};

  property p_joined_differences;
    @(posedge clk) disable iff (!rst_n) r2.valid && !$isunknown(
        {update_plain, restart_plain, update_whole, restart_whole}
    ) |-> update_borrow == update_plain[LOW_W] && restart_borrow == restart_plain[LOW_W] &&
        update_middle_zero == (update_plain[LOW_W-1:HALF_W] == '0) && r2_update_low[HALF_W-1:0] ==
        update_plain[HALF_W-1:0] && update_high == update_whole[SAMPLE_INDEX_W-1:LOW_W] &&
        restart_negative == restart_whole[SAMPLE_INDEX_W-1];
  endproperty
  a_joined_differences :
  assert property (p_joined_differences);

  // A stored entry is only checked when its flag says it is in use
  property p_checks_only_in_use;
    @(posedge clk) disable iff (!rst_n)
        (due.update_bad |-> r2.flags.update_pending) and (due.restart_bad |-> r2.flags.restart_pending)
        and ((due.state_bad || due.config_bad) |-> r2.flags.role != ROLE_OFF);
  endproperty
  a_checks_only_in_use :
  assert property (p_checks_only_in_use);
`endif

endmodule
