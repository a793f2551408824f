// One tracking lane: SLOTS_PER_LANE slots visited one per cycle in a ten-stage pipeline
//
// S0 reads the slot's tables, S1 and S2 check them, S3 decides what applies, S4 to S8 run the NCOs,
// the code path, the wipe and the accumulators, and S9 dumps and writes the state back. Every value a
// slave needs from its master is taken from the stage one ahead, where the master sits because it
// was read one cycle earlier.
module bk_corr_lane
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter int unsigned LANE = 0,
    parameter type frame_t = bk_frame_t,
    parameter type dump_t = bk_dump_t,
    parameter type snapshot_t = bk_snapshot_t,
    parameter type tap_entry_t = bk_tap_entry_t,
    parameter type sec_entry_t = bk_sec_entry_t,
    localparam int unsigned SLOTS_PER_LANE = CFG.slots_per_lane
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic         [  FRAME_CYCLE_W-1:0] frame_cycle,
    input  frame_t                             frame,
    input  tap_entry_t   [NUM_TAP_ENTRIES-1:0] tap_table,
    input  sec_entry_t   [NUM_SEC_ENTRIES-1:0] sec_table,
    input  slot_flags_t  [ SLOTS_PER_LANE-1:0] flags,
    output flag_update_t                       flag_update,
    input  entry_write_t                       entry_write,
    input  logic                               epoch_arm,
    input  logic         [ SAMPLE_INDEX_W-1:0] epoch_index,
    // Code RAM
    output logic                               code_read,
    output logic         [    CODE_ADDR_W-1:0] code_addr,
    input  logic         [CODE_WORD_CHIPS-1:0] code_chips,
    input  logic                               code_parity_error,
    // Dump FIFO pop side
    output logic                               fifo_not_empty,
    input  logic                               fifo_pop,
    output dump_t                              fifo_data,
    // Snapshots
    output logic                               snapshot_valid,
    output snapshot_t                          snapshot,
    // Events and counts
    output logic                               overrun,
    output logic         [         SLOT_W-1:0] overrun_slot,
    output logic         [ SAMPLE_INDEX_W-1:0] overrun_index,
    output logic                               late,
    output logic         [         SLOT_W-1:0] late_slot,
    output logic         [ SAMPLE_INDEX_W-1:0] late_index,
    output logic         [  LATE_DETAIL_W-1:0] late_samples,
    output logic                               discard,
    output logic                               visit_parity,
    output logic         [         SLOT_W-1:0] visit_parity_slot,
    output logic                               visit_parity_shadow,
    output table_e                             visit_parity_table,
    output logic         [ SAMPLE_INDEX_W-1:0] visit_parity_index,
    output logic                               commit_parity,
    output logic         [         SLOT_W-1:0] commit_parity_slot,
    output logic         [ SAMPLE_INDEX_W-1:0] commit_parity_index,
    output logic                               code_error,
    output logic         [         SLOT_W-1:0] code_error_slot,
    output logic         [    CODE_ADDR_W-1:0] code_error_word,
    output logic         [ SAMPLE_INDEX_W-1:0] code_error_index
);

  localparam int unsigned ADDR_W = $clog2(SLOTS_PER_LANE);
  localparam int unsigned STATE_W = $bits(slot_state_t) + 1;
  localparam int unsigned CONFIG_W = $bits(bk_slot_cfg_t) + 1;
  localparam int unsigned UPDATE_W = $bits(update_entry_t) + 1;
  localparam int unsigned RESTART_W = $bits(restart_entry_t) + 1;
  localparam int unsigned SLOT_BASE = LANE * SLOTS_PER_LANE;
  localparam logic [SAMPLES_W-1:0] SAMPLES_MAX = '1;

  typedef struct packed {
    logic [CHIP_W-1:0] chip;
    logic [CHIP_FRAC_W-1:0] chip_frac;
    logic signed [CARR_FREQ_W-1:0] carr_freq;
    logic [CODE_RATE_W-1:0] code_rate;
  } master_view_t;

  function automatic logic [SLOT_W-1:0] global_slot(input logic [SLOT_W-1:0] offset);
    return SLOT_W'(SLOT_BASE + 32'(offset));
  endfunction

  // S0: table reads, flags and the frame
  logic visit0;
  logic [SLOT_W-1:0] offset0;
  slot_flags_t flags0;
  bk_role_e next_role0;

  assign visit0  = 32'(frame_cycle) < SLOTS_PER_LANE;
  assign offset0 = SLOT_W'(frame_cycle);

  always_comb begin
    flags0 = '0;
    next_role0 = ROLE_OFF;
    for (int unsigned o = 0; o < SLOTS_PER_LANE; o++) begin
      if (visit0 && offset0 == SLOT_W'(o)) begin
        flags0 = flags[o];
        if (o % 2 == 0 && o + 1 < SLOTS_PER_LANE) begin
          next_role0 = flags[o+1].role;
        end
      end
    end
  end

  logic [STATE_W-1:0] state_rdata;
  logic [CONFIG_W-1:0] config_rdata;
  logic [CONFIG_W-1:0] shadow_even_rdata;
  logic [CONFIG_W-1:0] shadow_odd_rdata;
  logic [CONFIG_W-1:0] shadow_pair_rdata;
  logic [UPDATE_W-1:0] update_rdata;
  logic [RESTART_W-1:0] restart_rdata;
  logic state_we;
  logic [ADDR_W-1:0] state_waddr;
  logic [STATE_W-1:0] state_wdata;
  logic config_we;
  logic [ADDR_W-1:0] config_waddr;
  logic [CONFIG_W-1:0] config_wdata;

  bk_corr_tables #(
      .CFG(CFG)
  ) u_tables (
      .clk              (clk),
      .rst_n            (rst_n),
      .read             (visit0),
      .read_offset      (offset0),
      .entry_write      (entry_write),
      .state_we         (state_we),
      .state_waddr      (state_waddr),
      .state_wdata      (state_wdata),
      .config_we        (config_we),
      .config_waddr     (config_waddr),
      .config_wdata     (config_wdata),
      .state_rdata      (state_rdata),
      .config_rdata     (config_rdata),
      .shadow_even_rdata(shadow_even_rdata),
      .shadow_odd_rdata (shadow_odd_rdata),
      .shadow_pair_rdata(shadow_pair_rdata),
      .update_rdata     (update_rdata),
      .restart_rdata    (restart_rdata)
  );

  // S1 register
  logic r1_valid;
  logic [SLOT_W-1:0] r1_offset;
  slot_flags_t r1_flags;
  bk_role_e r1_next_role;
  logic [SAMPLE_INDEX_W-1:0] r1_index;
  logic r1_blank;
  logic r1_snap;
  bk_iq_t [NUM_STREAMS-1:0] r1_stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= visit0;
    end
  end

  always_ff @(posedge clk) begin
    r1_offset <= offset0;
    r1_flags <= flags0;
    r1_next_role <= next_role0;
    r1_index <= frame.index;
    r1_blank <= frame.blank || frame.blanked;
    r1_snap <= epoch_arm && frame.index == epoch_index;
    r1_stream <= frame.stream;
  end

  // S1 and S2: table checks and due tests
  checked_t r3;

  bk_corr_check u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .r1_valid         (r1_valid),
      .r1_offset        (r1_offset),
      .r1_flags         (r1_flags),
      .r1_next_role     (r1_next_role),
      .r1_index         (r1_index),
      .r1_blank         (r1_blank),
      .r1_snap          (r1_snap),
      .r1_stream        (r1_stream),
      .state_rdata      (state_rdata),
      .config_rdata     (config_rdata),
      .shadow_even_rdata(shadow_even_rdata),
      .shadow_odd_rdata (shadow_odd_rdata),
      .shadow_pair_rdata(shadow_pair_rdata),
      .update_rdata     (update_rdata),
      .restart_rdata    (restart_rdata),
      .r3               (r3)
  );

  // S3: apply
  visit_t r4;
  visit_t visit3;
  visit_events_t events3;

  bk_corr_apply #(
      .sec_entry_t(sec_entry_t)
  ) u_apply (
      .sec_table(sec_table),
      .checked  (r3),
      .master   (r4),
      .visit    (visit3),
      .events   (events3)
  );

  // S4 register
  visit_events_t r4_events;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r4 <= '0;
      r4_events <= '0;
    end else begin
      r4 <= visit3;
      r4_events <= r3.valid ? events3 : '0;
    end
  end

  assign visit_parity = r4.valid && r4_events.state_parity;
  assign visit_parity_slot = global_slot(r4.offset);
  assign visit_parity_shadow = r4_events.shadow_bad;
  assign visit_parity_table = r4_events.table_id;
  assign visit_parity_index = r4.index;
  assign late = r4.valid && r4_events.late;
  assign late_slot = global_slot(r4.offset);
  assign late_samples = r4_events.late_samples;
  assign late_index = r4.index;
  assign discard = r4.valid && r4_events.discard;

  // S4: code path, carrier low word, relative increment, wipe phase
  visit_t r5;
  logic code_epoch;
  logic [CHIP_W-1:0] code_chip;
  logic [CHIP_FRAC_W-1:0] code_chip_frac;
  logic [SEC_LEN_W-1:0] code_sec_length;
  logic code_early;
  logic code_prompt;
  logic code_late;
  logic [2:0] code_window;
  logic [LFSR_W-1:0] code_lfsr1;
  logic [LFSR_W-1:0] code_lfsr2;
  logic [LFSR_W-1:0] code_lfsr1_count;
  logic code_bad;
  logic [CODE_ADDR_W-1:0] code_word;

  bk_code_lane #(
      .tap_entry_t(tap_entry_t),
      .sec_entry_t(sec_entry_t)
  ) u_code (
      .clk             (clk),
      .rst_n           (rst_n),
      .tap_table       (tap_table),
      .sec_table       (sec_table),
      .in_valid        (r4.valid),
      .in_run          (r4.run_code),
      .in_fill         (r4.fill),
      .in_code_src     (r4.cfg.code_src),
      .in_code_index   (r4.cfg.code_index),
      .in_code_length  (r4.cfg.code_length),
      .in_lfsr1_init   (r4.cfg.lfsr1_init),
      .in_lfsr2_init   (r4.cfg.lfsr2_init),
      .in_boc          (r4.cfg.boc),
      .in_spacing      (r4.cfg.spacing),
      .in_sec_enable   (r4.cfg.sec_enable),
      .in_sec_index    (r4.cfg.sec_index),
      .in_chip         (r4.st.chip),
      .in_chip_frac    (r4.st.chip_frac),
      .in_code_rate    (r4.st.code_rate),
      .in_window       (r4.st.window),
      .in_lfsr1        (r4.st.lfsr1),
      .in_lfsr2        (r4.st.lfsr2),
      .in_lfsr1_count  (r4.st.lfsr1_count),
      .in_sec_count    (r4.st.sec_count),
      .in_sec_sync     (r4.st.sec_sync),
      .s5_epoch        (code_epoch),
      .s5_chip         (code_chip),
      .s5_chip_frac    (code_chip_frac),
      .s5_sec_length   (code_sec_length),
      .ram_read        (code_read),
      .ram_addr        (code_addr),
      .ram_chips       (code_chips),
      .ram_parity_error(code_parity_error),
      .s7_early        (code_early),
      .s7_prompt       (code_prompt),
      .s7_late         (code_late),
      .s7_window       (code_window),
      .s7_lfsr1        (code_lfsr1),
      .s7_lfsr2        (code_lfsr2),
      .s7_lfsr1_count  (code_lfsr1_count),
      .s7_parity_error (code_bad),
      .s7_word         (code_word)
  );

  logic [CARR_FREQ_W:0] carr_low4;
  logic signed [CARR_FREQ_W:0] rel_inc4;
  // Only the top bits of the slave's phase fraction index the carrier table
  /* verilator lint_off UNUSEDSIGNAL */
  logic [32:0] slave_phase4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PHASE_INDEX_W-1:0] phase_index4;
  logic [SAMPLES_W:0] samples_plus4;

  // Wide sums from here to S8 take their carries from a prefix network (prefix_sum)
  assign carr_low4 = prefix_sum({1'b0, r4.st.carr_phase[31:0]}, {1'b0, r4.st.carr_freq});
  assign rel_inc4 = prefix_sum((CARR_FREQ_W + 1)'(r4.st.rel_freq), (CARR_FREQ_W + 1)'(r4.rel_step));
  assign slave_phase4 = prefix_sum({1'b0, r5.st.carr_phase[31:0]}, {1'b0, r4.st.rel_phase[31:0]});
  assign phase_index4 = r4.run_slave ? slave_phase4[31:26] : r4.st.carr_phase[31:26];
  assign samples_plus4 = {1'b0, r4.st.samples} + 1'b1;

  logic [CARR_FREQ_W:0] r5_carr_low;
  logic [31:0] r5_carr_high_up;
  logic [31:0] r5_carr_high_down;
  logic signed [CARR_FREQ_W:0] r5_rel_inc;
  logic [PHASE_INDEX_W-1:0] r5_phase_index;
  logic [SAMPLES_W-1:0] r5_samples_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r5 <= '0;
    end else begin
      r5 <= r4;
    end
  end

  always_ff @(posedge clk) begin
    r5_carr_low <= carr_low4;
    r5_carr_high_up <= prefix_add(r4.st.carr_phase[63:32], 32'd1);
    r5_carr_high_down <= prefix_add(r4.st.carr_phase[63:32], 32'hffff_ffff);
    r5_rel_inc <= rel_inc4;
    r5_phase_index <= phase_index4;
    r5_samples_now <= samples_plus4[SAMPLES_W] ? SAMPLES_MAX : samples_plus4[SAMPLES_W-1:0];
  end

  // S5: carrier high word, relative low word, dump decision, carrier table, commit decisions
  visit_t r6;
  visit_t visit5;
  dump_info_t dump5;
  logic [31:0] carr_high5;
  logic [32:0] rel_low5;
  logic [PERIODS_W:0] periods_next5;
  logic [PERIODS_W-1:0] periods_count5;
  logic [PERIODS_W:0] integrated_next5;
  logic [PERIODS_W:0] periods_target5;
  logic [SEC_LEN_W:0] sec_next5;

  // The high word moves by one at most, so both neighbours are formed in S4 and the frequency's
  // sign and the low carry only select. The 32-bit add here missed the clock.
  assign carr_high5 = r5.st.carr_freq[CARR_FREQ_W-1] == r5_carr_low[CARR_FREQ_W] ?
      r5.st.carr_phase[63:32] : r5_carr_low[CARR_FREQ_W] ? r5_carr_high_up : r5_carr_high_down;

  // Relative low word by carry select, because a 32-bit ripple here missed the clock
  logic [16:0] rel_low_bottom5;
  logic [16:0] rel_low_top5;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [17:0] rel_low_top_carry5;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rel_low_bottom5 = {1'b0, r5.st.rel_phase[15:0]} + {1'b0, r5_rel_inc[15:0]};
  assign rel_low_top5 = {1'b0, r5.st.rel_phase[31:16]} + {1'b0, r5_rel_inc[31:16]};
  assign rel_low_top_carry5 = {1'b0, r5.st.rel_phase[31:16], 1'b1} + {1'b0, r5_rel_inc[31:16], 1'b1};
  assign rel_low5 = {
    rel_low_bottom5[16] ? rel_low_top_carry5[17:1] : rel_low_top5, rel_low_bottom5[15:0]
  };
  assign periods_next5 = {1'b0, r5.st.periods_done} + 1'b1;
  assign periods_count5 = periods_next5 > (PERIODS_W + 1)'(PERIODS_MAX) ? PERIODS_W'(PERIODS_MAX) :
      periods_next5[PERIODS_W-1:0];
  assign integrated_next5 = {1'b0, r5.st.periods_integrated} + 1'b1;
  assign periods_target5 = r5.st.full_periods ? {1'b0, r5.cfg.periods} : (PERIODS_W + 1)'(1);
  assign sec_next5 = {1'b0, r5.st.sec_count} + 1'b1;

  always_comb begin
    visit5 = r5;
    dump5.dump = r5.run_code && code_epoch && periods_next5 >= periods_target5 &&
        32'(r5_samples_now) >= MIN_DUMP_SAMPLES;
    dump5.periods = integrated_next5 > (PERIODS_W + 1)'(PERIODS_MAX) ? PERIODS_W'(PERIODS_MAX) :
        integrated_next5[PERIODS_W-1:0];
    dump5.samples = r5_samples_now;
    dump5.sec_used = r5.st.sec_count;
    if (r5.run_code) begin
      visit5.st.carr_phase = {carr_high5, r5_carr_low[31:0]};
      visit5.st.chip = code_chip;
      visit5.st.chip_frac = code_chip_frac;
      if (dump5.dump) begin
        visit5.st.periods_done = '0;
        visit5.st.periods_integrated = '0;
        visit5.st.samples = '0;
      end else begin
        visit5.st.samples = r5_samples_now;
        if (code_epoch) begin
          visit5.st.periods_done = periods_count5;
          visit5.st.periods_integrated = dump5.periods;
        end
      end
      if (code_epoch) begin
        visit5.st.sec_count = sec_next5 >= {1'b0, code_sec_length} ? '0 : sec_next5[SEC_LEN_W-1:0];
      end
    end
  end

  dump_info_t r6_dump;
  logic [32:0] r6_rel_low;
  logic r6_rel_inc_sign;
  logic [15:0] r6_rel_high_up;
  logic [15:0] r6_rel_high_down;
  logic signed [TRIG_W-1:0] r6_cos;
  logic signed [TRIG_W-1:0] r6_sin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r6 <= '0;
      r6_dump <= '0;
    end else begin
      r6 <= visit5;
      r6_dump <= r5.valid ? dump5 : '0;
    end
  end

  always_ff @(posedge clk) begin
    r6_rel_low <= rel_low5;
    r6_rel_inc_sign <= r5_rel_inc[CARR_FREQ_W];
    r6_rel_high_up <= r5.st.rel_phase[47:32] + 16'd1;
    r6_rel_high_down <= r5.st.rel_phase[47:32] - 16'd1;
    r6_cos <= carrier_cos(r5_phase_index);
    r6_sin <= carrier_sin(r5_phase_index);
  end

  // S6: relative high word, wipe products, end-of-visit commits
  visit_t r7;
  visit_t visit6;
  dump_info_t r7_dump;
  logic [15:0] rel_high6;
  logic signed [PRODUCT_W-1:0] product_ic6;
  logic signed [PRODUCT_W-1:0] product_qs6;
  logic signed [PRODUCT_W-1:0] product_qc6;
  logic signed [PRODUCT_W-1:0] product_is6;
  logic [REL_PHASE_W-1:0] rel_phase6;
  logic dump_here6;
  end_info_t end6;

  // The high word moves by one at most, and both neighbours come from S5, so the low carry and the
  // increment's sign only pick
  assign rel_high6 = r6_rel_low[32] == r6_rel_inc_sign ? r6.st.rel_phase[47:32] :
      r6_rel_low[32] ? r6_rel_high_up : r6_rel_high_down;
  assign product_ic6 = PRODUCT_W'(r6.sample.i) * PRODUCT_W'(r6_cos);
  assign product_qs6 = PRODUCT_W'(r6.sample.q) * PRODUCT_W'(r6_sin);
  assign product_qc6 = PRODUCT_W'(r6.sample.q) * PRODUCT_W'(r6_cos);
  assign product_is6 = PRODUCT_W'(r6.sample.i) * PRODUCT_W'(r6_sin);
  assign rel_phase6 = {rel_high6, r6_rel_low[31:0]};

  bk_corr_end #(
      .CFG(CFG)
  ) u_end (
      .clk         (clk),
      .rst_n       (rst_n),
      .r5          (r5),
      .dump5       (dump5.dump),
      .r6          (r6),
      .rel_phase6  (rel_phase6),
      .visit6      (visit6),
      .end6        (end6),
      .dump_here6  (dump_here6),
      .shadow_bad6 (commit_parity),
      .flag_update (flag_update),
      .config_we   (config_we),
      .config_waddr(config_waddr),
      .config_wdata(config_wdata)
  );

  // The commit parity event leaves S6 from registers loaded in S5
  always_ff @(posedge clk) begin
    commit_parity_slot  <= global_slot(r5.offset);
    commit_parity_index <= r5.index;
  end

  end_info_t r7_end;
  logic signed [PRODUCT_W-1:0] r7_product_ic;
  logic signed [PRODUCT_W-1:0] r7_product_qs;
  logic signed [PRODUCT_W-1:0] r7_product_qc;
  logic signed [PRODUCT_W-1:0] r7_product_is;
  logic r7_master_prompt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r7 <= '0;
      r7_dump <= '0;
      r7_end <= '0;
    end else begin
      r7 <= visit6;
      r7_dump <= r6_dump;
      r7_dump.dump <= r6.valid && dump_here6;
      r7_end <= r6.valid ? end6 : '0;
    end
  end

  // The master's prompt leaves the code path while its slave is in S6
  always_ff @(posedge clk) begin
    r7_product_ic <= product_ic6;
    r7_product_qs <= product_qs6;
    r7_product_qc <= product_qc6;
    r7_product_is <= product_is6;
    r7_master_prompt <= code_prompt;
  end

  // S7: wipe sums, code results, slave snapshot low word
  visit_t r8;
  visit_t visit7;
  logic [15:0] r8_carr_top_up;
  logic [15:0] r8_carr_top_down;
  logic [32:0] snap_low7;
  logic [16:0] snap_middle7;
  logic [15:0] snap_top7;
  logic [31:0] snap_high7;

  // Both halves of the snapshot sum are formed here, and S8 only adds the low carry, because the
  // three-input high sum in S8 missed the clock. The relative phase is 48 bits, so the top 16 bits
  // of the carrier phase only step by one, and the master registers both neighbours a stage ahead.
  assign snap_low7 = prefix_sum({1'b0, r8.st.carr_phase[31:0]}, {1'b0, r7.st.rel_phase[31:0]});
  assign snap_middle7 = {1'b0, r8.st.carr_phase[47:32]} + {1'b0, r7.st.rel_phase[47:32]};
  assign snap_top7 = snap_middle7[16] == r7.st.rel_phase[47] ? r8.st.carr_phase[63:48] :
      snap_middle7[16] ? r8_carr_top_up : r8_carr_top_down;
  assign snap_high7 = {snap_top7, snap_middle7[15:0]};

  always_comb begin
    visit7 = r7;
    if (r7.run_code) begin
      visit7.st.window = code_window;
      visit7.st.lfsr1 = code_lfsr1;
      visit7.st.lfsr2 = code_lfsr2;
      visit7.st.lfsr1_count = code_lfsr1_count;
      if (code_bad) begin
        visit7.st.degraded = 1'b1;
      end
    end
  end

  // The code parity event leaves from a register, one cycle behind the degraded flag, so the RAM's
  // parity flag from the code unit does not run straight through the lane to the event sources
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_error <= 1'b0;
    end else begin
      code_error <= r7.valid && r7.run_code && code_bad;
    end
  end

  always_ff @(posedge clk) begin
    code_error_slot  <= global_slot(r7.offset);
    code_error_word  <= code_word;
    code_error_index <= r7.index;
  end

  dump_info_t r8_dump;
  end_info_t r8_end;
  logic signed [WIPE_W-1:0] r8_wipe_i;
  logic signed [WIPE_W-1:0] r8_wipe_q;
  logic signed [WIPE_W:0] r8_wipe_i_negated;
  logic signed [WIPE_W:0] r8_wipe_q_negated;
  logic r8_early;
  logic r8_prompt;
  logic r8_late;
  logic [32:0] r8_snap_low;
  logic [31:0] r8_snap_high;
  master_view_t r8_master;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r8 <= '0;
      r8_dump <= '0;
      r8_end <= '0;
    end else begin
      r8 <= visit7;
      r8_dump <= r7_dump;
      r8_end <= r7_end;
    end
  end

  always_ff @(posedge clk) begin
    r8_wipe_i <= WIPE_W'(r7_product_ic) + WIPE_W'(r7_product_qs);
    r8_wipe_q <= WIPE_W'(r7_product_qc) - WIPE_W'(r7_product_is);
    r8_wipe_i_negated <= -(WIPE_W + 1)'(r7_product_ic) - (WIPE_W + 1)'(r7_product_qs);
    r8_wipe_q_negated <= (WIPE_W + 1)'(r7_product_is) - (WIPE_W + 1)'(r7_product_qc);
    r8_early <= code_early;
    r8_prompt <= r7.run_slave ? r7_master_prompt : code_prompt;
    r8_late <= code_late;
    r8_snap_low <= snap_low7;
    r8_snap_high <= snap_high7;
    r8_carr_top_up <= r7.st.carr_phase[63:48] + 16'd1;
    r8_carr_top_down <= r7.st.carr_phase[63:48] - 16'd1;
    r8_master.chip <= r8.st.chip;
    r8_master.chip_frac <= r8.st.chip_frac;
    r8_master.carr_freq <= r8.st.carr_freq;
    r8_master.code_rate <= r8.st.code_rate;
  end

  // S8: accumulate, slave snapshot high word
  // The last stage holds the whole visit, and synthesis drops the bits that S9 does not read
  /* verilator lint_off UNUSEDSIGNAL */
  visit_t r9;
  /* verilator lint_on UNUSEDSIGNAL */
  accs_t acc8;
  logic [31:0] snap_high8;

  // Both signs of each wipe sum come from S7, so the replica bit only selects the term. The sums of
  // two 10-bit products cannot overflow 11 bits, so the S7 negation equals the negated sum.
  function automatic logic signed [ACC_W-1:0] correlate(
      input logic signed [ACC_W-1:0] acc, input logic signed [WIPE_W-1:0] value,
      input logic signed [WIPE_W:0] negated, input logic replica);
    logic signed [WIPE_W:0] term;
    term = replica ? negated : (WIPE_W + 1)'(value);
    return prefix_add(acc, 32'(term));
  endfunction

  always_comb begin
    acc8 = r8.st.acc;
    if (!r8.blank && r8.run_code) begin
      acc8.early_i  = correlate(r8.st.acc.early_i, r8_wipe_i, r8_wipe_i_negated, r8_early);
      acc8.early_q  = correlate(r8.st.acc.early_q, r8_wipe_q, r8_wipe_q_negated, r8_early);
      acc8.prompt_i = correlate(r8.st.acc.prompt_i, r8_wipe_i, r8_wipe_i_negated, r8_prompt);
      acc8.prompt_q = correlate(r8.st.acc.prompt_q, r8_wipe_q, r8_wipe_q_negated, r8_prompt);
      acc8.late_i   = correlate(r8.st.acc.late_i, r8_wipe_i, r8_wipe_i_negated, r8_late);
      acc8.late_q   = correlate(r8.st.acc.late_q, r8_wipe_q, r8_wipe_q_negated, r8_late);
    end else if (!r8.blank && r8.run_slave) begin
      acc8.prompt_i = correlate(r8.st.acc.prompt_i, r8_wipe_i, r8_wipe_i_negated, r8_prompt);
      acc8.prompt_q = correlate(r8.st.acc.prompt_q, r8_wipe_q, r8_wipe_q_negated, r8_prompt);
    end
  end

  assign snap_high8 = prefix_add(r8_snap_high, 32'(r8_snap_low[32]));

  // The parity of the state that S9 keeps, everything but the accumulators and the two marks that
  // a dump clears, is taken here from r8 in parts, because the whole tree in S9 missed the clock
  localparam int unsigned KEPT_PARTS = ($bits(slot_state_t) + PARITY_PART_W - 1) / PARITY_PART_W;

  slot_state_t kept8;

  always_comb begin
    kept8 = r8.st;
    kept8.acc = '0;
    kept8.degraded = 1'b0;
    kept8.restarted = 1'b0;
  end

  dump_info_t r9_dump;
  end_info_t r9_end;
  logic [KEPT_PARTS-1:0] r9_kept_parts;
  accs_t r9_acc;
  logic [CARR_PHASE_W-1:0] r9_slave_phase;
  logic [CHIP_W-1:0] r9_master_chip;
  logic [CHIP_FRAC_W-1:0] r9_master_chip_frac;
  logic signed [CARR_FREQ_W-1:0] r9_master_carr_freq;
  logic [CODE_RATE_W-1:0] r9_master_code_rate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r9 <= '0;
      r9_dump <= '0;
      r9_end <= '0;
      r9_kept_parts <= '0;
    end else begin
      r9 <= r8;
      r9_dump <= r8_dump;
      r9_end <= r8_end;
      r9_kept_parts <= KEPT_PARTS'(part_parity(PARITY_WORD_W'(kept8)));
    end
  end

  always_ff @(posedge clk) begin
    r9_acc <= acc8;
    r9_slave_phase <= {snap_high8, r8_snap_low[31:0]};
    r9_master_chip <= r8_master.chip;
    r9_master_chip_frac <= r8_master.chip_frac;
    r9_master_carr_freq <= r8_master.carr_freq;
    r9_master_code_rate <= r8_master.code_rate;
  end

  // S9: dumps, write-back, snapshot
  bk_corr_retire #(
      .SLOTS_PER_LANE(SLOTS_PER_LANE),
      .LANE          (LANE),
      .dump_t        (dump_t),
      .snapshot_t    (snapshot_t)
  ) u_retire (
      .clk                (clk),
      .rst_n              (rst_n),
      .r9                 (r9),
      .r8_valid           (r8.valid),
      .r8_run_slave       (r8.run_slave),
      .r8_offset          (r8.offset),
      .r9_dump            (r9_dump),
      .r9_end             (r9_end),
      .r9_kept_parts      (r9_kept_parts),
      .r9_acc             (r9_acc),
      .r9_slave_phase     (r9_slave_phase),
      .r9_master_chip     (r9_master_chip),
      .r9_master_chip_frac(r9_master_chip_frac),
      .r9_master_carr_freq(r9_master_carr_freq),
      .r9_master_code_rate(r9_master_code_rate),
      .fifo_not_empty     (fifo_not_empty),
      .fifo_pop           (fifo_pop),
      .fifo_data          (fifo_data),
      .overrun            (overrun),
      .overrun_slot       (overrun_slot),
      .overrun_index      (overrun_index),
      .state_we           (state_we),
      .state_waddr        (state_waddr),
      .state_wdata        (state_wdata),
      .snapshot_valid     (snapshot_valid),
      .snapshot           (snapshot)
  );

`ifndef SYNTHESIS
  // A slave's code phase is its master's: the master sits one stage ahead, same sample
  property p_slave_follows_master;
    @(posedge clk) disable iff (!rst_n) r4.valid && r4.run_slave |->
        r5.valid && r5.offset == r4.offset - 1'b1 && r5.index == r4.index && r5.run_code &&
        r5.role == ROLE_MASTER;
  endproperty
  a_slave_follows_master :
  assert property (p_slave_follows_master);

  property p_slave_snapshot_chip;
    @(posedge clk) disable iff (!rst_n) r7.valid && r7.run_slave |->
        r8.valid && r8.index == r7.index && r8.offset == r7.offset - 1'b1;
  endproperty
  a_slave_snapshot_chip :
  assert property (p_slave_snapshot_chip);

  property p_relative_high_neighbours;
    @(posedge clk) disable iff (!rst_n)
        r6_rel_high_up == r6.st.rel_phase[47:32] + 16'd1 &&
        r6_rel_high_down == r6.st.rel_phase[47:32] - 16'd1;
  endproperty
  a_relative_high_neighbours :
  assert property (p_relative_high_neighbours);

  property p_carrier_top_neighbours;
    @(posedge clk) disable iff (!rst_n)
        r8_carr_top_up == r8.st.carr_phase[63:48] + 16'd1 &&
        r8_carr_top_down == r8.st.carr_phase[63:48] - 16'd1;
  endproperty
  a_carrier_top_neighbours :
  assert property (p_carrier_top_neighbours);

  property p_negated_wipe;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {r8_wipe_i, r8_wipe_q}
    ) |-> r8_wipe_i_negated == -(WIPE_W + 1)'(r8_wipe_i) &&
        r8_wipe_q_negated == -(WIPE_W + 1)'(r8_wipe_q);
  endproperty
  a_negated_wipe :
  assert property (p_negated_wipe);

  // The master flag that S2 formed matches the visit now in S4
  property p_from_master;
    @(posedge clk) disable iff (!rst_n) r3.valid |->
        r3.from_master == (r3.offset[0] && r4.valid && r4.offset == r3.offset - 1'b1);
  endproperty
  a_from_master :
  assert property (p_from_master);

  // The state is written back before the slot is read again
  property p_write_before_read;
    @(posedge clk) disable iff (!rst_n) visit0 |-> !(r9.valid && r9.offset == offset0) &&
        !(r8.valid && r8.offset == offset0) && !(r7.valid && r7.offset == offset0);
  endproperty
  a_write_before_read :
  assert property (p_write_before_read);

  // Carrier phase is the sum of the applied frequency words: a shadow sum per slot, armed at the first
  // running visit and again after a parity error or a visit that started the slot from zeros
  logic [  CARR_PHASE_W-1:0] shadow_phase [SLOTS_PER_LANE];
  logic [SLOTS_PER_LANE-1:0] shadow_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_known <= '0;
    end else if (r9.valid) begin
      if (r9.run_code && !r9.st.degraded) begin
        shadow_phase[ADDR_W'(r9.offset)] <= shadow_known[ADDR_W'(r9.offset)] && !r9.zeroed ?
            shadow_phase[ADDR_W'(r9.offset)] + CARR_PHASE_W'(r9.st.carr_freq) : r9.st.carr_phase;
        shadow_known[ADDR_W'(r9.offset)] <= 1'b1;
      end else begin
        shadow_known[ADDR_W'(r9.offset)] <= 1'b0;
      end
    end
  end

  property p_phase_is_sum_of_increments;
    @(posedge clk) disable iff (!rst_n)
        r9.valid && r9.run_code && !r9.st.degraded && shadow_known[ADDR_W'(r9.offset)] && !r9.zeroed |->
        r9.st.carr_phase == shadow_phase[ADDR_W'(r9.offset)] + CARR_PHASE_W'(r9.st.carr_freq);
  endproperty
  a_phase_is_sum_of_increments :
  assert property (p_phase_is_sum_of_increments);

  property p_zeroed_phase_starts_at_zero;
    @(posedge clk) disable iff (!rst_n) r9.valid && r9.run_code && r9.zeroed |->
        r9.st.carr_phase == CARR_PHASE_W'(r9.st.carr_freq);
  endproperty
  a_zeroed_phase_starts_at_zero :
  assert property (p_zeroed_phase_starts_at_zero);

  property p_frame_cycle_in_range;
    @(posedge clk) disable iff (!rst_n) 32'(frame_cycle) < CFG.frame_cycles;
  endproperty
  a_frame_cycle_in_range :
  assert property (p_frame_cycle_in_range);
`endif

endmodule
