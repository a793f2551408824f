// Code path of one lane: code NCO, chip window, Gold step, replicas
//
// A visit enters in S4 with its effective code state. We add the code rate, find the chip two ahead
// of the prompt and step the Gold registers towards it, and in S5 read the code RAM if the visit
// advances a chip or fills the window after a restart. In S6 the new chip lands in the window and the
// early, prompt and late replica bits are formed with BOC and the secondary chip.
module bk_code_lane
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    parameter type tap_entry_t = bk_tap_entry_t,
    parameter type sec_entry_t = bk_sec_entry_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  tap_entry_t   [NUM_TAP_ENTRIES-1:0] tap_table,
    input  sec_entry_t   [NUM_SEC_ENTRIES-1:0] sec_table,
    // S4 inputs
    input  logic                               in_valid,
    input  logic                               in_run,
    input  logic                               in_fill,
    input  bk_code_src_e                       in_code_src,
    input  logic         [    TAP_INDEX_W-1:0] in_code_index,
    input  logic         [         CHIP_W-1:0] in_code_length,
    input  logic         [         LFSR_W-1:0] in_lfsr1_init,
    input  logic         [         LFSR_W-1:0] in_lfsr2_init,
    input  logic                               in_boc,
    input  logic         [      SPACING_W-1:0] in_spacing,
    input  logic                               in_sec_enable,
    input  logic         [    SEC_INDEX_W-1:0] in_sec_index,
    input  logic         [         CHIP_W-1:0] in_chip,
    input  logic         [    CHIP_FRAC_W-1:0] in_chip_frac,
    input  logic         [    CODE_RATE_W-1:0] in_code_rate,
    input  logic         [                2:0] in_window,
    input  logic         [         LFSR_W-1:0] in_lfsr1,
    input  logic         [         LFSR_W-1:0] in_lfsr2,
    input  logic         [         LFSR_W-1:0] in_lfsr1_count,
    input  logic         [      SEC_LEN_W-1:0] in_sec_count,
    input  logic                               in_sec_sync,
    // S5 outputs
    output logic                               s5_epoch,
    output logic         [         CHIP_W-1:0] s5_chip,
    output logic         [    CHIP_FRAC_W-1:0] s5_chip_frac,
    output logic         [      SEC_LEN_W-1:0] s5_sec_length,
    // Code RAM read in S5, data in S6
    output logic                               ram_read,
    output logic         [    CODE_ADDR_W-1:0] ram_addr,
    input  logic         [CODE_WORD_CHIPS-1:0] ram_chips,
    // Parity flag of that read, in S7
    input  logic                               ram_parity_error,
    // S7 outputs, registered at the end of S6 but for the parity flag
    output logic                               s7_early,
    output logic                               s7_prompt,
    output logic                               s7_late,
    output logic         [                2:0] s7_window,
    output logic         [         LFSR_W-1:0] s7_lfsr1,
    output logic         [         LFSR_W-1:0] s7_lfsr2,
    output logic         [         LFSR_W-1:0] s7_lfsr1_count,
    output logic                               s7_parity_error,
    output logic         [    CODE_ADDR_W-1:0] s7_word
);

  localparam int unsigned HALF_SHIFT = CHIP_FRAC_W - 5;
  localparam int unsigned CHIP_BIT_W = $clog2(CODE_WORD_CHIPS);
  localparam int unsigned WORD_IN_CODE_W = $clog2(WORDS_PER_CODE);

  // The count test uses the chip-width sum_equals
  if (LFSR_W != CHIP_W) begin : g_bad_widths
    $error("bk_code_lane needs LFSR_W equal to CHIP_W");
  end

  // S4: code add, chip indices, Gold step, early and late fractions
  logic [CHIP_FRAC_W:0] frac_sum;
  logic [CHIP_W:0] chip_plus_one;
  logic [CHIP_W:0] chip_plus_two;
  logic chip_wraps;
  logic [CHIP_W-1:0] chip_next;
  logic [CHIP_W-1:0] fetch_index;
  logic [CHIP_FRAC_W:0] half_spacing;
  logic [CHIP_FRAC_W:0] early_sum;
  logic [CHIP_FRAC_W:0] late_diff;
  logic [4:0] spacing_used;
  tap_entry_t taps;
  logic [LFSR_W-1:0] mask;
  logic [LFSR_W-1:0] top;
  logic [LFSR_W-1:0] init1;
  logic [LFSR_W-1:0] init2;
  logic [LFSR_W-1:0] gold1_next;
  logic [LFSR_W-1:0] gold2_next;
  logic [LFSR_W-1:0] gold_count_next;
  logic [LFSR_W-1:0] count_plus_one;
  logic count_restart;
  logic [LFSR_W-1:0] fill1;
  logic [LFSR_W-1:0] fill2;
  logic [LFSR_W-1:0] fill_count;
  logic fill_chip0;
  logic sec_chip;
  sec_entry_t sec_entry;

  assign frac_sum = prefix_sum({1'b0, in_chip_frac}, {1'b0, in_code_rate});
  assign chip_plus_one = {1'b0, in_chip} + 1'b1;
  assign chip_plus_two = {1'b0, in_chip} + (CHIP_W + 1)'(2);
  assign chip_wraps = chip_plus_one >= {1'b0, in_code_length};
  assign chip_next = frac_sum[CHIP_FRAC_W] ? (chip_wraps ? '0 : chip_plus_one[CHIP_W-1:0]) : in_chip;

  // The wrapped index is summed beside chip n + 2 and its sign picks. The Gold step tests for the
  // fetch of chip 0 as chip n + 2 equal to the length in the low bits, which holds exactly when
  // fetch_index is zero, so the select of the Gold registers waits for no add or subtraction.
  logic [CHIP_W+1:0] fetch_wrapped;
  logic fetch_first;

  assign fetch_wrapped = {1'b0, chip_plus_two} - {2'b0, in_code_length};
  assign fetch_index = fetch_wrapped[CHIP_W+1] ? chip_plus_two[CHIP_W-1:0] : fetch_wrapped[CHIP_W-1:0];
  assign fetch_first = sum_equals(in_chip, CHIP_W'(2), in_code_length);

  assign spacing_used = in_spacing > SPACING_W'(SPACING_MAX) ? 5'(SPACING_MAX) : 5'(in_spacing);
  assign half_spacing = (CHIP_FRAC_W + 1)'(spacing_used) << HALF_SHIFT;
  assign early_sum = {1'b0, in_chip_frac} + half_spacing;
  assign late_diff = {1'b0, in_chip_frac} - half_spacing;

  // Gold registers follow chip n + 1 and step towards the fetched chip
  assign taps = tap_table[in_code_index];
  assign mask = lfsr_mask(taps.length);
  assign top = lfsr_top(taps.length);
  assign init1 = in_lfsr1_init & mask;
  assign init2 = in_lfsr2_init & mask;
  assign count_plus_one = in_lfsr1_count + 1'b1;
  assign count_restart = taps.reset_count != '0 && sum_equals(
      in_lfsr1_count, CHIP_W'(1), taps.reset_count
  );

  always_comb begin
    if (fetch_first) begin
      gold1_next = init1;
      gold2_next = init2;
      gold_count_next = '0;
    end else begin
      gold2_next = lfsr_step(in_lfsr2, taps.taps2, mask, top);
      if (count_restart) begin
        gold1_next = init1;
        gold_count_next = '0;
      end else begin
        gold1_next = lfsr_step(in_lfsr1, taps.taps1, mask, top);
        gold_count_next = count_plus_one;
      end
    end
  end

  // Restart fill: chip 0 from the initial states, registers stepped to chip 1
  always_comb begin
    fill_chip0 = init1[0] ^ init2[0];
    fill2 = lfsr_step(init2, taps.taps2, mask, top);
    if (taps.reset_count == LFSR_W'(1)) begin
      fill1 = init1;
      fill_count = '0;
    end else begin
      fill1 = lfsr_step(init1, taps.taps1, mask, top);
      fill_count = LFSR_W'(1);
    end
  end

  assign sec_entry = sec_table[in_sec_index];

  // Secondary codes have at most 128 chips, so the count's top bit never selects a chip
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEC_LEN_W-1:0] sec_count_used;
  /* verilator lint_on UNUSEDSIGNAL */
  assign sec_count_used = in_sec_count;
  assign sec_chip = in_sec_enable && in_sec_sync && sec_entry.chips[sec_count_used[6:0]];

  // S5 registers
  logic s5_advance;
  logic s5_valid;
  logic s5_run;
  logic s5_fill;
  logic s5_memory;
  logic [TAP_INDEX_W-1:0] s5_code_index;
  logic [CHIP_BIT_W+WORD_IN_CODE_W-1:0] s5_fetch_index;
  logic s5_early_carry;
  logic s5_early_top;
  logic s5_late_borrow;
  logic s5_late_top;
  logic s5_prompt_top;
  logic s5_boc;
  logic s5_sec_chip;
  logic [2:0] s5_window;
  logic [LFSR_W-1:0] s5_lfsr1;
  logic [LFSR_W-1:0] s5_lfsr2;
  logic [LFSR_W-1:0] s5_lfsr1_count;
  logic s5_gold_chip;
  logic s5_gold_chip0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
      s5_run <= 1'b0;
      s5_fill <= 1'b0;
      s5_advance <= 1'b0;
      s5_epoch <= 1'b0;
    end else begin
      s5_valid <= in_valid;
      s5_run <= in_valid && in_run;
      s5_fill <= in_valid && in_run && in_fill;
      s5_advance <= in_valid && in_run && frac_sum[CHIP_FRAC_W];
      s5_epoch <= in_valid && in_run && frac_sum[CHIP_FRAC_W] && chip_wraps;
    end
  end

  always_ff @(posedge clk) begin
    s5_chip <= chip_next;
    s5_chip_frac <= frac_sum[CHIP_FRAC_W-1:0];
    s5_sec_length <= sec_entry.length;
    s5_memory <= in_code_src == CODE_SRC_MEMORY;
    s5_code_index <= in_code_index;
    s5_fetch_index <= fetch_index[CHIP_BIT_W+WORD_IN_CODE_W-1:0];
    s5_early_carry <= early_sum[CHIP_FRAC_W];
    s5_early_top <= early_sum[CHIP_FRAC_W-1];
    s5_late_borrow <= late_diff[CHIP_FRAC_W];
    s5_late_top <= late_diff[CHIP_FRAC_W-1];
    s5_prompt_top <= in_chip_frac[CHIP_FRAC_W-1];
    s5_boc <= in_boc;
    s5_sec_chip <= sec_chip;
    s5_window <= in_window;
    if (in_fill) begin
      s5_lfsr1 <= fill1;
      s5_lfsr2 <= fill2;
      s5_lfsr1_count <= fill_count;
      s5_gold_chip <= fill1[0] ^ fill2[0];
    end else if (frac_sum[CHIP_FRAC_W]) begin
      s5_lfsr1 <= gold1_next;
      s5_lfsr2 <= gold2_next;
      s5_lfsr1_count <= gold_count_next;
      s5_gold_chip <= gold1_next[0] ^ gold2_next[0];
    end else begin
      s5_lfsr1 <= in_lfsr1;
      s5_lfsr2 <= in_lfsr2;
      s5_lfsr1_count <= in_lfsr1_count;
      s5_gold_chip <= 1'b0;
    end
    s5_gold_chip0 <= fill_chip0;
  end

  // S5: code RAM read for an advance or a fill
  logic code_mapped;

  assign code_mapped = s5_code_index < TAP_INDEX_W'(MEM_CODES);
  assign ram_read = s5_run && s5_memory && code_mapped && (s5_advance || s5_fill);
  assign ram_addr = s5_fill ? {s5_code_index, WORD_IN_CODE_W'(0)} :
      {s5_code_index, s5_fetch_index[CHIP_BIT_W+WORD_IN_CODE_W-1:CHIP_BIT_W]};

  // S6 registers
  logic s6_fill;
  logic s6_advance;
  logic s6_read;
  logic s6_memory;
  logic [CHIP_BIT_W-1:0] s6_chip_bit;
  logic [CODE_ADDR_W-1:0] s6_addr;
  logic s6_early_carry;
  logic s6_early_top;
  logic s6_late_borrow;
  logic s6_late_top;
  logic s6_prompt_top;
  logic s6_boc;
  logic s6_sec_chip;
  logic [2:0] s6_window;
  logic [LFSR_W-1:0] s6_lfsr1;
  logic [LFSR_W-1:0] s6_lfsr2;
  logic [LFSR_W-1:0] s6_lfsr1_count;
  logic s6_gold_chip;
  logic s6_gold_chip0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_fill <= 1'b0;
      s6_advance <= 1'b0;
      s6_read <= 1'b0;
    end else begin
      s6_fill <= s5_fill;
      s6_advance <= s5_advance;
      s6_read <= ram_read;
    end
  end

  always_ff @(posedge clk) begin
    s6_memory <= s5_memory;
    s6_chip_bit <= s5_fetch_index[CHIP_BIT_W-1:0];
    s6_addr <= ram_addr;
    s6_early_carry <= s5_early_carry;
    s6_early_top <= s5_early_top;
    s6_late_borrow <= s5_late_borrow;
    s6_late_top <= s5_late_top;
    s6_prompt_top <= s5_prompt_top;
    s6_boc <= s5_boc;
    s6_sec_chip <= s5_sec_chip;
    s6_window <= s5_window;
    s6_lfsr1 <= s5_lfsr1;
    s6_lfsr2 <= s5_lfsr2;
    s6_lfsr1_count <= s5_lfsr1_count;
    s6_gold_chip <= s5_gold_chip;
    s6_gold_chip0 <= s5_gold_chip0;
  end

  // S6: new chip, window and replicas
  logic [CODE_WORD_CHIPS-1:0] chips_read;
  logic fetched_chip;
  logic fill_c0;
  logic fill_c1;
  logic [2:0] window_used;
  logic [2:0] window_next;
  logic early_chip;
  logic late_chip;

  assign chips_read = s6_read ? ram_chips : '0;
  assign fetched_chip = s6_memory ? chips_read[s6_chip_bit] : s6_gold_chip;
  assign fill_c0 = s6_memory ? chips_read[0] : s6_gold_chip0;
  assign fill_c1 = s6_memory ? chips_read[1] : s6_gold_chip;
  assign window_used = s6_fill ? {fill_c1, fill_c0, fill_c0} : s6_window;

  always_comb begin
    if (s6_fill) begin
      window_next = window_used;
    end else if (s6_advance) begin
      window_next = {fetched_chip, s6_window[2], s6_window[1]};
    end else begin
      window_next = s6_window;
    end
  end

  assign early_chip = s6_early_carry ? window_used[2] : window_used[1];
  assign late_chip  = s6_late_borrow ? window_used[0] : window_used[1];

  // The RAM's parity flag arrives registered, in step with S7
  logic s7_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_read <= 1'b0;
    end else begin
      s7_read <= s6_read;
    end
  end

  assign s7_parity_error = s7_read && ram_parity_error;

  always_ff @(posedge clk) begin
    s7_early <= early_chip ^ (s6_boc && s6_early_top) ^ s6_sec_chip;
    s7_prompt <= window_used[1] ^ (s6_boc && s6_prompt_top) ^ s6_sec_chip;
    s7_late <= late_chip ^ (s6_boc && s6_late_top) ^ s6_sec_chip;
    s7_window <= window_next;
    s7_lfsr1 <= s6_lfsr1;
    s7_lfsr2 <= s6_lfsr2;
    s7_lfsr1_count <= s6_lfsr1_count;
    s7_word <= s6_addr;
  end

`ifndef SYNTHESIS
  // A visit advances at most one chip
  property p_one_chip_per_visit;
    @(posedge clk) disable iff (!rst_n) s5_advance |-> s5_run;
  endproperty
  a_one_chip_per_visit :
  assert property (p_one_chip_per_visit);

  // A restart starts at chip 0 with zero fraction, so it cannot advance in its own visit
  property p_fill_never_advances;
    @(posedge clk) disable iff (!rst_n) s5_fill |-> !s5_advance;
  endproperty
  a_fill_never_advances :
  assert property (p_fill_never_advances);

  property p_read_only_when_running;
    @(posedge clk) disable iff (!rst_n) ram_read |-> s5_valid && s5_run;
  endproperty
  a_read_only_when_running :
  assert property (p_read_only_when_running);

  property p_carry_free_tests;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {fetch_index, taps.reset_count, count_plus_one}
    ) |-> fetch_first == (fetch_index == '0) &&
        count_restart == (taps.reset_count != '0 && count_plus_one == taps.reset_count);
  endproperty
  a_carry_free_tests :
  assert property (p_carry_free_tests);

  property p_fetch_in_code;
    @(posedge clk) disable iff (!rst_n) in_valid && in_run && in_code_length > 2 |-> fetch_index < in_code_length;
  endproperty
  a_fetch_in_code :
  assert property (p_fetch_in_code);
`endif

endmodule
