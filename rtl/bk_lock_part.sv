// Lock pipeline for one part of a job: PLI, magnitude means, C/N0, frequency lock, sync and symbols
//
// A part enters with its slot's lock row read from the row RAM and leaves 13 cycles later, when the
// updated row is written back. Stages are fixed, so a master part and its slave part follow each
// other one cycle apart and never meet on a resource. Sync, symbols and packets run for masters and
// singles only; a slave row keeps those fields at zero.
module bk_lock_part
  import bk_pkg::*;
  import bk_integ_pkg::*;
  import bk_lock_cn0_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type sec_entry_t = bk_sec_entry_t,
    localparam int unsigned SLOTS = CFG.lanes * CFG.slots_per_lane
) (
    input logic clk,
    input logic rst_n,

    input logic          issue_valid,
    input bk_lock_part_t issue,

    input bk_limits_t                       limits,
    input sec_entry_t [NUM_SEC_ENTRIES-1:0] sec_table,

    output logic                            done_valid,
    output logic                            done_tag,
    output logic                            done_slave,
    output bk_part_result_t                 done_result,
    output logic                            done_freq_lock,
    output logic                            done_bit_sync,
    output logic                            done_sec_sync,
    output logic                            done_sync,
    output logic            [PERIODS_W-1:0] done_epoch_adjust,
    output logic            [SEC_LEN_W-1:0] done_sec_adjust,
    output logic                            row_error,

    output logic              word_valid,
    output logic [SLOT_W-1:0] word_slot,
    output logic [       2:0] word_index,
    output logic [      63:0] word_data,

    output logic                      close_valid,
    output logic [        SLOT_W-1:0] close_slot,
    output logic [        SLOT_W-1:0] close_slot_ahead,
    output logic [               5:0] close_count,
    output logic [SAMPLE_INDEX_W-1:0] close_index,
    output logic [               7:0] close_dumps,
    output logic                      close_bit_sync,
    output logic                      close_sec_sync
);

  localparam int unsigned STAGES = 13;
  localparam int unsigned LEVEL_W = LOG_W + 4;
  localparam int unsigned LEVEL_TABLE_W = LOG_W - 5;
  localparam int unsigned LEVEL_UPPER_W = LEVEL_W - LEVEL_TABLE_W;
  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);
  localparam logic signed [15:0] SOFT_MAX = 16'sd127;
  localparam int unsigned CN0_OFFSET = 17443;
  localparam logic [7:0] WINDOW_MAX = 8'd128;
  localparam int unsigned SYM_HALF_W = SYM_SUM_W / 2;
  localparam int unsigned PARITY_PARTS = 32;

  // Lock row
  typedef struct packed {
    logic signed [15:0] pli_avg;
    logic pli_started;
    logic [31:0] mag;
    logic [31:0] dev;
    logic [7:0] count;
    logic [PERIODS_W-1:0] avg_periods;
    logic [7:0] freq_count;
    logic freq_lock;
    logic bit_sync;
    logic sec_sync;
    logic [4:0] hist_phase;
    logic [5:0] hist_max;
    logic [4:0] hist_max_bin;
    logic [7:0] hist_total;
    logic prev_sign;
    logic prev_ok;
    logic [7:0] edge_phase;
    logic [7:0] sym_len;
    logic [SYNC_BITS-1:0] sync_bits;
    logic [7:0] window_count;
    logic signed [SYM_SUM_W-1:0] sym_sum;
    logic [7:0] sym_dumps;
    logic [5:0] packet_count;
    logic [63:0] packet_word;
    logic [SAMPLE_INDEX_W-1:0] packet_index;
    logic [7:0] packet_dumps;
  } row_t;

  typedef struct packed {
    logic parity;
    row_t row;
  } stored_row_t;

  // Power level in parts: the table part of the sum with its carry, and the upper part for either
  // carry
  typedef struct packed {
    logic [LEVEL_TABLE_W:0]   lower;
    logic [LEVEL_UPPER_W-1:0] upper;
    logic [LEVEL_UPPER_W-1:0] upper_carry;
  } level_parts_t;

  // Everything a part carries down the pipeline
  typedef struct packed {
    bk_lock_part_t in;
    row_t row;
    logic reset;
    logic row_bad;
    logic flush;
    logic old_bit_sync;
    logic old_sec_sync;
    logic signed [15:0] pli;
    logic freq_ok;
    logic sign;
    logic signed [16:0] pli_diff;
    logic signed [32:0] mag_diff;
    logic signed [32:0] mag_negated;
    logic signed [16:0] pli_step;
    logic signed [32:0] mag_step;
    logic first_means;
    logic [31:0] below;
    logic [4:0] lead_below;
    logic [4:0] lead_old_n;
    level_parts_t drop_level;
    level_parts_t ok_level;
    logic power_test;
    logic [3:0] start_shift;
    logic power_drop;
    logic power_ok;
    logic frozen;
    logic pli_frozen;
    logic [31:0] abs_diff;
    logic [16:0] dev_low;
    logic signed [32:0] dev_step;
    logic [3:0] dev_shift;
    logic [31:0] dev_shifted;
    logic phase_lock;
    logic pli_drop;
    logic [4:0] lead_new_a;
    logic [4:0] lead_n;
    logic [4:0] lead_s;
    logic [LOG_W-1:0] log_new_a;
    logic [LOG_W-1:0] log_n;
    logic [LOG_W-1:0] log_s;
    logic signed [14:0] log_ratio;
    logic [7:0] cn0_bin;
    logic signed [16:0] cn0_log;
    logic signed [27:0] prod_hi;
    logic signed [27:0] prod_lo;
    logic signed [27:0] prod;
    logic [15:0] cn0;
    logic started;
    logic [4:0] bit_len;
    logic edge_event;
    logic [4:0] edge_bin;
    logic [5:0] bin_count;
    logic [7:0] phase_rem;
    logic take_window;
    logic [7:0] sec_len;
    logic [9:0] sec_len_three;
    logic [SYNC_BITS-1:0] sec_chips;
    logic [63:0] pop_groups;
    logic [23:0] pop_quads;
    logic [7:0] miss;
    logic [7:0] edge_rem;
    logic symbol_end;
    logic [SYM_HALF_W:0] sym_low;
    logic signed [SYM_SUM_W-1:0] sym_value;
    logic [7:0] sym_dumps_new;
    logic [2:0] dumps_log;
    logic [5:0] sym_shift;
    logic signed [SYM_SUM_W-1:0] sym_shifted;
    logic signed [7:0] symbol;
    logic [7:0] adjust_rem;
    logic [7:0] sec_rem;
    logic [7:0] expected_chip;
    logic [PERIODS_W-1:0] epoch_adjust;
    logic [SEC_LEN_W-1:0] sec_adjust;
    logic word_write;
    logic [2:0] word_index;
    logic [63:0] word_data;
    logic close;
    logic [5:0] close_count;
    logic [SAMPLE_INDEX_W-1:0] close_index;
    logic [7:0] close_dumps;
    logic row_parity;
    logic slot_known;
    logic [PARITY_PARTS-1:0] parity_parts;
  } work_t;

  work_t stage[1:STAGES];
  logic [STAGES:1] stage_valid;
  work_t next[1:STAGES];

  // Thresholds of the integrity tail
  logic unused_limits;
  assign unused_limits = ^{limits.innov, limits.relock, limits.recover_dumps, limits.loss_dumps,
                           limits.lock_dumps, limits.pull_in_dumps, limits.band_tol};

  stored_row_t read_row;
  stored_row_t write_row;
  logic [SLOTS-1:0] known;

  // Row RAM
  // RAM enables are gated with reset, because the pipeline flops hold random values until the
  // first clock edge of a reset that starts low, and the RAM checks every access.
  bk_ram_1r1w #(
      .WIDTH($bits(stored_row_t)),
      .DEPTH(SLOTS)
  ) u_row_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (issue_valid && rst_n),
      .raddr(issue.slot[SLOT_INDEX_W-1:0]),
      .rdata(read_row),
      .we   (stage_valid[STAGES] && rst_n),
      .waddr(stage[STAGES].in.slot[SLOT_INDEX_W-1:0]),
      .wdata(write_row)
  );

  always_comb begin
    write_row.row = stage[STAGES].row;
    write_row.parity = stage[STAGES].row_parity;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '0;
    end else if (stage_valid[STAGES]) begin
      known[stage[STAGES].in.slot[SLOT_INDEX_W-1:0]] <= 1'b1;
    end
  end

  function automatic logic [3:0] floor_log2_9(input logic [8:0] x);
    logic [3:0] p;
    p = '0;
    for (int i = 0; i < 9; i++) begin
      if (x[i]) p = 4'(i);
    end
    return p;
  endfunction

  // Means start as plain averages and settle to their smoothing shift
  // Two restoring remainder steps at bits low + 1 and low taken at once, for a value below four
  // times the divisor there. The three multiples are tried side by side and the largest that fits
  // is taken, which is what the two steps in turn would leave.
  function automatic logic [7:0] rem_pair(input logic [7:0] value, input logic [7:0] divisor,
                                          input logic [9:0] divisor_three, input int unsigned low);
    logic [12:0] one;
    logic [12:0] two;
    logic [12:0] three;
    one   = {5'b0, value} - (13'(divisor) << low);
    two   = {5'b0, value} - (13'(divisor) << (low + 1));
    three = {5'b0, value} - (13'(divisor_three) << low);
    if (three[12:8] == '0) return three[7:0];
    else if (two[12:8] == '0) return two[7:0];
    else if (one[12:8] == '0) return one[7:0];
    else return value;
  endfunction

  function automatic logic [2:0] floor_log2(input logic [7:0] x);
    logic [2:0] p;
    p = '0;
    for (int i = 0; i < 8; i++) begin
      if (x[i]) p = 3'(i);
    end
    return p;
  endfunction

  // A 16-bit difference with its borrow, by carry select over two bytes
  function automatic logic [16:0] subtract_select(input logic [15:0] a, input logic [15:0] b,
                                                  input logic borrow);
    logic [8:0] low;
    logic [8:0] high;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [9:0] high_borrow;
    /* verilator lint_on UNUSEDSIGNAL */
    low = {1'b0, a[7:0]} - {1'b0, b[7:0]} - 9'(borrow);
    high = {1'b0, a[15:8]} - {1'b0, b[15:8]};
    high_borrow = {1'b0, a[15:8], 1'b0} - {1'b0, b[15:8], 1'b1};
    return low[8] ? {high_borrow[9:1], low[7:0]} : {high, low[7:0]};
  endfunction

  // A 32-bit difference with its sign, from three 16-bit halves side by side
  function automatic logic [32:0] difference_select(input logic [31:0] a, input logic [31:0] b);
    logic [16:0] low;
    logic [16:0] high;
    logic [16:0] high_borrow;
    low = subtract_select(a[15:0], b[15:0], 1'b0);
    high = subtract_select(a[31:16], b[31:16], 1'b0);
    high_borrow = subtract_select(a[31:16], b[31:16], 1'b1);
    return {low[16] ? high_borrow : high, low[15:0]};
  endfunction

  // The leading one of a - b, or zero where b is the larger. It is found on each half of the
  // difference beside the borrows, and the low borrow then picks between the high half's two forms.
  function automatic logic [4:0] lead_of_difference(input logic [31:0] a, input logic [31:0] b);
    logic [16:0] low;
    logic [16:0] high;
    logic [16:0] high_borrow;
    logic [ 4:0] lead_low;
    logic [ 3:0] lead_high;
    logic [ 3:0] lead_high_borrow;
    logic [ 4:0] lead_plain;
    logic [ 4:0] lead_borrowed;
    low = subtract_select(a[15:0], b[15:0], 1'b0);
    high = subtract_select(a[31:16], b[31:16], 1'b0);
    high_borrow = subtract_select(a[31:16], b[31:16], 1'b1);
    lead_low = lead_one({16'b0, low[15:0]});
    lead_high = 4'(lead_one({16'b0, high[15:0]}));
    lead_high_borrow = 4'(lead_one({16'b0, high_borrow[15:0]}));
    lead_plain = high[16] ? '0 : high[15:0] != '0 ? {1'b1, lead_high} : lead_low;
    lead_borrowed = high_borrow[16] ? '0 :
        high_borrow[15:0] != '0 ? {1'b1, lead_high_borrow} : lead_low;
    return low[16] ? lead_borrowed : lead_plain;
  endfunction

  // A 32-bit sum from a low 16-bit half and the high half for either carry, side by side
  function automatic logic [31:0] sum_select(input logic [31:0] a, input logic [31:0] b);
    logic [16:0] low;
    logic [15:0] high;
    logic [15:0] high_carry;
    low = {1'b0, a[15:0]} + {1'b0, b[15:0]};
    high = a[31:16] + b[31:16];
    high_carry = a[31:16] + b[31:16] + 16'd1;
    return {low[16] ? high_carry : high, low[15:0]};
  endfunction

  // Parities of the stored row in parts of nearly equal width
  function automatic logic [PARITY_PARTS-1:0] row_parity_parts(input stored_row_t stored);
    logic [PARITY_PARTS-1:0] parts;
    parts = '0;
    for (int i = 0; i < $bits(stored_row_t); i++) begin
      parts[i%PARITY_PARTS] ^= stored[i];
    end
    return parts;
  endfunction

  // A power level: the log of the deviation plus a threshold. The table part of the log arrives
  // late, behind the shift by the leading one, so the upper part of the sum is formed for both
  // carries from the leading one and the threshold alone. The parts are registered and the low
  // carry picks in the next stage, because the pick in the same stage still missed the clock.
  function automatic level_parts_t level_sum(input logic [31:0] x, input logic [4:0] p,
                                             input logic [15:0] offset);
    level_parts_t parts;
    logic [LEVEL_TABLE_W-1:0] log_lower;
    logic [LEVEL_W-1:0] wide_offset;
    logic [LEVEL_UPPER_W-1:0] log_upper;
    log_lower = LEVEL_TABLE_W'(log2_finish(x, p));
    wide_offset = LEVEL_W'(offset);
    log_upper = LEVEL_UPPER_W'(x == '0 ? 5'd0 : p);
    parts.upper = log_upper + wide_offset[LEVEL_W-1:LEVEL_TABLE_W];
    parts.upper_carry = log_upper + wide_offset[LEVEL_W-1:LEVEL_TABLE_W] + 1'b1;
    parts.lower = {1'b0, log_lower} + {1'b0, wide_offset[LEVEL_TABLE_W-1:0]};
    return parts;
  endfunction

  function automatic logic [LEVEL_W-1:0] level_pick(input level_parts_t parts);
    return {
      parts.lower[LEVEL_TABLE_W] ? parts.upper_carry : parts.upper, parts.lower[LEVEL_TABLE_W-1:0]
    };
  endfunction

  // Part entry
  always_comb begin
    next[1] = '0;
    next[1].in = issue;
  end

  // Row parity, reset and the flush of an open packet
  // The PLI and the signs are found here from the registered part, away from the part select,
  // whose select line drives every bit of the part.
  always_comb begin
    work_t w;
    logic slot_known;
    logic [16:0] abs_disc;
    logic [16:0] abs_freq;
    logic [16:0] scaled;
    w = stage[1];
    abs_disc = w.in.disc < 0 ? -{w.in.disc[15], w.in.disc} : {w.in.disc[15], w.in.disc};
    abs_freq = w.in.freq_disc < 0 ? -{w.in.freq_disc[15], w.in.freq_disc} :
        {w.in.freq_disc[15], w.in.freq_disc};
    scaled = w.in.slave ? abs_disc >> 9 : abs_disc >> 8;
    w.pli = pli_table(scaled > 17'd63 ? 6'd63 : scaled[5:0]);
    w.freq_ok = abs_freq <= {1'b0, limits.freq_lock};
    w.sign = w.in.prompt_i[ACC_W-1];

    // The parity is taken in parts here and finished in the next stage, which clears a row that
    // fails it. The row as read then meets no parity tree on its way to this stage's flops.
    slot_known = 32'(stage[1].in.slot) < SLOTS ? known[stage[1].in.slot[SLOT_INDEX_W-1:0]] : 1'b0;
    w.slot_known = slot_known;
    w.parity_parts = row_parity_parts(read_row);
    w.reset = w.in.restart || !slot_known;
    w.flush = !w.in.slave && slot_known && read_row.row.packet_count != '0 &&
        (w.in.restart || w.in.head_state != CH_TRACK);
    w.old_bit_sync = slot_known && read_row.row.bit_sync;
    w.old_sec_sync = slot_known && read_row.row.sec_sync;
    w.row = w.reset ? '0 : read_row.row;
    if (w.reset && w.flush) begin
      w.row.packet_count = read_row.row.packet_count;
      w.row.packet_word  = read_row.row.packet_word;
      w.row.packet_index = read_row.row.packet_index;
      w.row.packet_dumps = read_row.row.packet_dumps;
    end

    // A cleared row has count 0 and takes no power test, so the old deviation's leading one
    // needs no reset
    w.lead_old_n = lead_one(read_row.row.dev);
    next[2] = w;
  end

  // Differences and power test levels
  logic row_bad_now;

  assign row_bad_now = stage[2].slot_known && (^stage[2].parity_parts) != 1'b0;

  always_comb begin
    work_t w;
    w = stage[2];
    w.row_bad = row_bad_now;
    w.pli_diff = 17'(w.pli) - 17'(w.row.pli_avg);
    w.mag_diff = $signed(difference_select(w.in.mag, w.row.mag));

    // The reverse difference is also the distance below the mean
    w.mag_negated = $signed(difference_select(w.row.mag, w.in.mag));
    w.below = w.mag_negated < 0 ? '0 : w.mag_negated[31:0];
    w.lead_below = lead_of_difference(w.row.mag, w.in.mag);
    w.first_means = w.row.count == '0 || w.in.periods != w.row.avg_periods;
    w.drop_level = level_sum(w.row.dev, w.lead_old_n, limits.power_drop);
    w.ok_level = level_sum(w.row.dev, w.lead_old_n, limits.power_ok);
    w.power_test = ({1'b0, w.row.count} >> limits.dev_shift) != '0;
    w.start_shift = floor_log2_9({1'b0, w.row.count} + 9'd1);

    // Clear a row that failed its parity. The sums above are then unused, because a cleared row
    // starts its means and takes no power test.
    if (w.row_bad) begin
      w.row = '0;
      w.first_means = 1'b1;
      w.power_test = 1'b0;
      w.flush = 1'b0;
      w.old_bit_sync = 1'b0;
      w.old_sec_sync = 1'b0;
    end
    next[3] = w;
  end

  // Power tests
  always_comb begin
    work_t w;
    logic [LEVEL_W-1:0] log_below;
    logic [32:0] magnitude;
    logic signed [32:0] mag_by_limit;
    logic signed [32:0] mag_by_start;
    w = stage[3];
    log_below = LEVEL_W'(log2_finish(w.below, w.lead_below));
    w.power_drop = w.power_test && log_below > level_pick(w.drop_level);
    w.power_ok = !w.power_test || log_below <= level_pick(w.ok_level);
    w.frozen = w.in.degraded || w.in.head_state == CH_DEGRADED || w.in.head_state == CH_LOST ||
        w.power_drop;

    // A master or single keeps its PLI average running in DEGRADED, so that its phase lock there
    // is evidence of the signal and not the value it left TRACK with
    w.pli_frozen = w.in.degraded || (w.in.slave && w.in.head_state == CH_DEGRADED) ||
        w.in.head_state == CH_LOST || w.power_drop;
    magnitude = w.mag_diff < 0 ? unsigned'(w.mag_negated) : unsigned'(w.mag_diff);
    w.abs_diff = magnitude[32] ? '1 : magnitude[31:0];

    // The deviation step is formed for every part over this stage and the next, and is used only
    // where the mean update takes it. It steps by the smaller of the threshold and start shifts.
    w.dev_low = {1'b0, w.abs_diff[15:0]} - {1'b0, w.row.dev[15:0]};
    w.dev_shift = limits.dev_shift < w.start_shift ? limits.dev_shift : w.start_shift;

    // The mean steps are shifted here so that the next stage only adds
    w.pli_step = w.pli_diff >>> limits.pli_shift;
    mag_by_limit = w.mag_diff >>> limits.mag_shift;
    mag_by_start = w.mag_diff >>> w.start_shift;
    w.mag_step = limits.mag_shift < w.start_shift ? mag_by_limit : mag_by_start;
    next[4] = w;
  end

  // Smoothed PLI, magnitude mean and frequency count
  always_comb begin
    work_t w;
    logic [16:0] dev_high;
    w = stage[4];
    dev_high = {1'b0, w.abs_diff[31:16]} - {1'b0, w.row.dev[31:16]} - 17'(w.dev_low[16]);
    w.dev_step = $signed({dev_high, w.dev_low[15:0]});
    w.dev_shifted = 32'(w.dev_step >>> w.dev_shift);

    // The symbol sum takes its low half here and its high half in the next stage
    w.sym_low = {1'b0, w.row.sym_sum[SYM_HALF_W-1:0]} + {1'b0, w.in.prompt_i[SYM_HALF_W-1:0]};

    // A slave's relative phase before its seed step is not the one it will track, so its PLI
    // average starts again at the first dump after the step and the skipped dump.
    if (w.in.pli_hold) begin
      w.row.pli_started = 1'b0;
    end else if (!w.pli_frozen) begin
      if (!w.row.pli_started) begin
        w.row.pli_avg = w.pli;
        w.row.pli_started = 1'b1;
      end else begin
        w.row.pli_avg = 16'(17'(w.row.pli_avg) + w.pli_step);
      end
    end

    if (!w.frozen) begin
      if (w.first_means) begin
        w.row.mag = w.in.mag;
        w.row.dev = '0;
        w.row.count = 8'd1;
        w.row.avg_periods = w.in.periods;
      end else begin
        w.row.mag   = sum_select(w.row.mag, w.mag_step[31:0]);
        w.row.count = w.row.count == 8'hFF ? w.row.count : w.row.count + 8'd1;
      end
      if (!w.in.slave) begin
        if (w.freq_ok) begin
          w.row.freq_count = w.row.freq_count == 8'hFF ? w.row.freq_count : w.row.freq_count + 8'd1;
        end else begin
          w.row.freq_count = '0;
        end
      end
    end

    // The lock flags are taken from the new PLI average here, because the phase lock drives most
    // of the next stage's sync front end
    w.phase_lock = w.row.pli_started && w.row.pli_avg >= limits.pli_lock;
    w.pli_drop = w.row.pli_started && w.row.pli_avg < limits.pli_drop;
    next[5] = w;
  end

  // Deviation mean, lock flags and the sync front end
  always_comb begin
    work_t w;
    logic [4:0] bin;
    logic [5:0] count_now;
    logic [HIST_BINS-1:0][HIST_BIN_W-1:0] histogram;
    logic [SYNC_BITS-1:0] window;
    logic [SYM_SUM_W-SYM_HALF_W-1:0] prompt_high;
    logic [SYM_SUM_W-SYM_HALF_W-1:0] sym_high;
    w = stage[5];
    bin = '0;
    count_now = '0;
    histogram = '0;
    window = '0;
    prompt_high = (SYM_SUM_W - SYM_HALF_W)'(w.in.prompt_i >>> SYM_HALF_W);
    sym_high = '0;

    if (!w.frozen && !w.first_means) begin
      w.row.dev = sum_select(w.row.dev, w.dev_shifted);
    end
    w.lead_new_a = lead_one(w.row.mag);
    w.lead_s = lead_one({10'b0, w.in.samples});

    if (!w.in.slave) begin
      if (w.row.freq_count >= limits.freq_dumps) begin
        w.row.freq_lock = 1'b1;
      end
      w.started = w.in.sec_enable ? w.row.sec_sync : w.row.bit_sync;
      w.bit_len = limits.bit_periods > 5'd20 ? 5'd20 : limits.bit_periods;

      // Bit sync
      if (!w.in.sec_enable && !w.row.bit_sync) begin
        if (w.bit_len <= 5'd1) begin
          if (w.phase_lock) begin
            w.row.bit_sync = 1'b1;
            w.row.sym_len = 8'd1;
            w.row.edge_phase = '0;
          end
        end else begin
          bin = w.row.hist_phase;
          histogram = w.row.sync_bits[HIST_BINS*HIST_BIN_W-1:0];
          count_now = 32'(bin) < HIST_BINS ? histogram[bin] : '0;
          w.edge_event = w.phase_lock && w.row.prev_ok && w.in.periods == 5'd1 &&
              w.sign != w.row.prev_sign;
          w.edge_bin = bin;
          w.bin_count = count_now == 6'd63 ? count_now : count_now + 6'd1;
          if (w.edge_event && w.row.hist_total != 8'hFF) begin
            w.row.hist_total = w.row.hist_total + 8'd1;
          end
          w.row.prev_sign = w.sign;
          w.row.prev_ok = w.phase_lock && w.in.periods == 5'd1 && !w.frozen;
          w.phase_rem = 8'(w.row.hist_phase) + 8'(w.in.periods);
        end
      end

      // Secondary-code window
      if (w.in.sec_enable && !w.row.sec_sync) begin
        w.sec_len   = sec_table[w.in.sec_index].length;
        w.sec_chips = sec_table[w.in.sec_index].chips;
        if (w.phase_lock && w.in.periods == 5'd1 && !w.frozen) begin
          window = '0;
          for (int j = 0; j < SYNC_BITS; j++) begin
            if (j + 1 < int'(w.sec_len)) begin
              window[j] = w.row.sync_bits[(j+1)%SYNC_BITS];
            end else if (j + 1 == int'(w.sec_len)) begin
              window[j] = w.sign;
            end
          end
          w.row.sync_bits = window;
          w.row.window_count = w.row.window_count == WINDOW_MAX ? WINDOW_MAX :
              w.row.window_count + 8'd1;
          w.take_window = 1'b1;
        end else begin
          w.row.window_count = '0;
        end
      end

      // Symbol sum and phase
      if (w.started) begin
        sym_high = w.row.sym_sum[SYM_SUM_W-1:SYM_HALF_W] + prompt_high +
            (SYM_SUM_W - SYM_HALF_W)'(w.sym_low[SYM_HALF_W]);
        w.sym_value = {sym_high, w.sym_low[SYM_HALF_W-1:0]};
        w.sym_dumps_new = w.row.sym_dumps == 8'hFF ? w.row.sym_dumps : w.row.sym_dumps + 8'd1;
        w.edge_rem = w.row.edge_phase + 8'(w.in.periods);
        w.symbol_end = w.edge_rem >= w.row.sym_len;
      end
    end
    next[6] = w;
  end

  // Histogram write, first remainder steps, first popcount level
  always_comb begin
    work_t w;
    logic [SYNC_BITS-1:0] masked;
    w = stage[6];
    w.log_new_a = log2_finish(w.row.mag, w.lead_new_a);
    w.lead_n = lead_one(w.row.dev);
    w.log_s = log2_finish({10'b0, w.in.samples}, w.lead_s);
    if (w.edge_event) begin
      w.row.sync_bits[HIST_BIN_W*w.edge_bin+:HIST_BIN_W] = w.bin_count;
      if (w.bin_count > w.row.hist_max) begin
        w.row.hist_max = w.bin_count;
        w.row.hist_max_bin = w.edge_bin;
      end
    end
    w.phase_rem = rem_steps(w.phase_rem, 8'(w.bit_len), 4, 2);
    masked = '0;
    for (int j = 0; j < SYNC_BITS; j++) begin
      if (j < int'(w.sec_len)) masked[j] = w.row.sync_bits[j] ^ w.sec_chips[j];
    end
    for (int g = 0; g < 16; g++) begin
      w.pop_groups[4*g+:4] = 4'($countones(masked[8*g+:8]));
    end
    w.edge_rem = rem_steps(w.edge_rem, w.row.sym_len, 7, 5);
    w.dumps_log = floor_log2(w.sym_dumps_new);
    next[7] = w;
  end

  // Bit sync decision inputs, second popcount level, symbol shift
  always_comb begin
    work_t w;
    logic signed [7:0] shift;
    w = stage[7];
    w.log_n = log2_finish(w.row.dev, w.lead_n);
    w.phase_rem = rem_steps(w.phase_rem, 8'(w.bit_len), 1, 0);
    for (int q = 0; q < 4; q++) begin
      w.pop_quads[6*q+:6] = 6'(w.pop_groups[16*q+:4]) + 6'(w.pop_groups[16*q+4+:4]) +
          6'(w.pop_groups[16*q+8+:4]) + 6'(w.pop_groups[16*q+12+:4]);
    end
    w.edge_rem = rem_steps(w.edge_rem, w.row.sym_len, 4, 2);
    shift = $signed({3'b0, w.log_new_a[LOG_W-1:8]}) + $signed({5'b0, w.dumps_log}) - 8'sd6;
    w.sym_shift = shift < 0 ? '0 : shift[5:0];
    next[8] = w;
  end

  // Bit sync, miss count, symbol phase, shifted symbol
  always_comb begin
    work_t w;
    logic signed [6:0] phase_diff;
    logic signed [15:0] above_floor;
    logic bit_sync_now;
    logic [7:0] rem_kept_len;
    logic [7:0] rem_bit_len;
    w = stage[8];
    phase_diff = '0;
    bit_sync_now = 1'b0;

    // The symbol phase steps are taken with both symbol lengths that this stage can leave, so
    // the bit sync test only selects between them
    rem_kept_len = rem_steps(w.edge_rem, w.row.sym_len, 1, 0);
    rem_bit_len = rem_steps(w.edge_rem, 8'(w.bit_len), 1, 0);
    w.log_ratio = $signed({2'b0, w.log_new_a}) - $signed({2'b0, w.log_n});
    above_floor = 16'(w.log_ratio) - 16'(CN0_FLOOR);
    if (above_floor < 0) begin
      w.cn0_bin = '0;
    end else if (above_floor >= 16'(4 * CN0_ENTRIES)) begin
      w.cn0_bin = 8'(CN0_ENTRIES - 1);
    end else begin
      w.cn0_bin = above_floor[9:2];
    end
    if (!w.in.slave && !w.in.sec_enable && !w.row.bit_sync && w.bit_len > 5'd1) begin
      w.row.hist_phase = w.phase_rem[4:0];
      if (w.row.hist_max >= limits.bit_edges &&
          ({2'b0, w.row.hist_total} - {4'b0, w.row.hist_max}) * 10'd4 <= {4'b0, w.row.hist_max})
      begin
        phase_diff = $signed({2'b0, w.phase_rem[4:0]}) - $signed({2'b0, w.row.hist_max_bin});
        bit_sync_now = 1'b1;
        w.row.bit_sync = 1'b1;
        w.row.sym_len = 8'(w.bit_len);
        w.row.edge_phase = phase_diff < 0 ? 8'(phase_diff + $signed({2'b0, w.bit_len})) :
            8'(phase_diff);
      end
    end
    w.miss = 8'(w.pop_quads[5:0]) + 8'(w.pop_quads[11:6]) + 8'(w.pop_quads[17:12]) +
        8'(w.pop_quads[23:18]);
    w.edge_rem = bit_sync_now ? rem_bit_len : rem_kept_len;
    w.sym_shifted = w.sym_value >>> w.sym_shift;
    next[9] = w;
  end

  // Secondary sync, symbol phase and the soft symbol
  always_comb begin
    work_t w;
    logic  sec_hit;
    w = stage[9];
    sec_hit = 1'b0;
    w.cn0_log = (17'(w.log_ratio) + 17'(cn0_correction(w.cn0_bin))) * 17'sd2 -
        $signed({4'b0, w.log_s});
    if (w.take_window && w.sec_len != '0 && w.row.window_count >= w.sec_len) begin
      sec_hit = {8'b0, w.miss} <= {8'b0, limits.sec_errors} ||
          {8'b0, w.miss} + {8'b0, limits.sec_errors} >= {8'b0, w.sec_len};
      if (sec_hit) begin
        w.row.sec_sync = 1'b1;
        w.row.sym_len = w.sec_len;
        w.row.edge_phase = '0;
      end
    end
    if (w.started) begin
      w.row.edge_phase = w.edge_rem;
    end
    if (w.sym_shifted > SYM_SUM_W'(SOFT_MAX)) begin
      w.symbol = 8'sd127;
    end else if (w.sym_shifted < -SYM_SUM_W'(SOFT_MAX)) begin
      w.symbol = -8'sd127;
    end else begin
      w.symbol = w.sym_shifted[7:0];
    end
    next[10] = w;
  end

  // Products for C/N0, symbol store and packet close, first adjust steps
  always_comb begin
    work_t w;
    logic [2:0] position;
    logic [63:0] filled;
    logic [5:0] stored;
    logic [7:0] sec_length;
    w = stage[10];
    position = '0;
    filled = '0;
    stored = '0;
    w.prod_hi = (28'(w.cn0_log) <<< 9) + (28'(w.cn0_log) <<< 8);
    w.prod_lo = (28'(w.cn0_log) <<< 1) + 28'(w.cn0_log);
    w.adjust_rem = rem_steps(w.row.edge_phase, 8'(w.in.cfg_periods), 6, 3);
    sec_length = w.in.sec_enable ? sec_table[w.in.sec_index].length : 8'd1;
    w.sec_len = sec_length == '0 ? 8'd1 : sec_length;
    w.sec_len_three = 10'(w.sec_len) + {1'b0, w.sec_len, 1'b0};
    w.sec_rem = rem_steps(w.in.sec_count, w.sec_len, 7, 4);

    if (w.flush) begin
      w.word_write = w.row.packet_count[2:0] != '0;
      w.word_index = w.row.packet_count[5:3];
      w.word_data = w.row.packet_word;
      w.close = 1'b1;
      w.close_count = w.row.packet_count;
      w.close_index = w.row.packet_index;
      w.close_dumps = w.row.packet_dumps;
      w.row.packet_count = '0;
      w.row.packet_word = '0;
    end else if (w.started && w.symbol_end && w.in.head_state == CH_TRACK) begin
      position = w.row.packet_count[2:0];
      filled   = w.row.packet_word | (64'(unsigned'(w.symbol)) << (8 * position));
      stored   = w.row.packet_count + 6'd1;
      if (w.row.packet_count == '0) begin
        w.row.packet_index = w.in.index;
      end
      w.row.packet_dumps = w.sym_dumps_new;
      if (position == 3'd7) begin
        w.word_write = 1'b1;
        w.word_index = w.row.packet_count[5:3];
        w.word_data = filled;
        w.row.packet_word = '0;
      end else begin
        w.row.packet_word = filled;
      end
      if (stored == 6'(PACKET_SYMBOLS)) begin
        w.close = 1'b1;
        w.close_count = stored;
        w.close_index = w.row.packet_index;
        w.close_dumps = w.sym_dumps_new;
        w.row.packet_count = '0;
      end else begin
        w.row.packet_count = stored;
      end
    end

    if (w.started) begin
      if (w.symbol_end) begin
        w.row.sym_sum   = '0;
        w.row.sym_dumps = '0;
      end else begin
        w.row.sym_sum   = w.sym_value;
        w.row.sym_dumps = w.sym_dumps_new;
      end
    end
    next[11] = w;
  end

  // C/N0 sum, remaining adjust steps, expected secondary chip
  always_comb begin
    work_t w;
    w = stage[11];
    w.prod = w.prod_hi + w.prod_lo + 28'sd128;
    w.adjust_rem = rem_steps(w.adjust_rem, 8'(w.in.cfg_periods), 2, 0);
    w.sec_rem =
        rem_pair(rem_pair(w.sec_rem, w.sec_len, w.sec_len_three, 2), w.sec_len, w.sec_len_three, 0);
    w.expected_chip = w.row.edge_phase == '0 ? w.sec_len - 8'd1 : w.row.edge_phase - 8'd1;
    next[12] = w;
  end

  // C/N0 and the adjusts
  always_comb begin
    work_t w;
    logic signed [20:0] level;
    logic signed [8:0] chip_diff;
    logic sync_now;
    w = stage[12];
    level = 21'(w.prod >>> 8) + 21'(CN0_OFFSET);
    if (w.row.count < limits.cn0_dumps || level < 0) begin
      w.cn0 = '0;
    end else if (level > 21'sd65535) begin
      w.cn0 = 16'hFFFF;
    end else begin
      w.cn0 = level[15:0];
    end
    sync_now = w.in.sec_enable ? w.row.sec_sync : w.row.bit_sync;
    w.epoch_adjust = !w.in.slave && sync_now ? w.adjust_rem[PERIODS_W-1:0] : '0;
    chip_diff = $signed({1'b0, w.expected_chip}) - $signed({1'b0, w.sec_rem});
    if (!w.in.slave && w.in.sec_enable && w.row.sec_sync) begin
      w.sec_adjust = chip_diff < 0 ? 8'(chip_diff + $signed({1'b0, w.sec_len})) : 8'(chip_diff);
    end else begin
      w.sec_adjust = '0;
    end

    // The row is final here, so its parity is registered ahead of the write
    w.row_parity = ^w.row;
    next[13] = w;
  end

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:1], issue_valid};
    end
  end

  for (genvar n = 1; n <= STAGES; n++) begin : g_stage
    always_ff @(posedge clk) begin
      stage[n] <= next[n];
    end
  end

  // Results and packet requests
  assign done_valid = stage_valid[STAGES];
  assign done_tag = stage[STAGES].in.tag;
  assign done_slave = stage[STAGES].in.slave;
  assign done_result = '{
          phase_lock: stage[STAGES].phase_lock,
          pli_drop: stage[STAGES].pli_drop,
          power_drop: stage[STAGES].power_drop,
          power_ok: stage[STAGES].power_ok,
          cn0: stage[STAGES].cn0,
          row_bad: stage[STAGES].row_bad
      };
  assign done_freq_lock = !stage[STAGES].in.slave && stage[STAGES].row.freq_lock;
  assign done_bit_sync = !stage[STAGES].in.slave && stage[STAGES].row.bit_sync;
  assign done_sec_sync = !stage[STAGES].in.slave && stage[STAGES].row.sec_sync;
  assign done_sync = !stage[STAGES].in.slave &&
      (stage[STAGES].in.sec_enable ? stage[STAGES].row.sec_sync : stage[STAGES].row.bit_sync);
  assign done_epoch_adjust = stage[STAGES].epoch_adjust;
  assign done_sec_adjust = stage[STAGES].sec_adjust;

  assign row_error = stage_valid[2] && row_bad_now;

  assign word_valid = stage_valid[11] && stage[11].word_write;
  assign word_slot = stage[11].in.slot;
  assign word_index = stage[11].word_index;
  assign word_data = stage[11].word_data;
  assign close_valid = stage_valid[11] && stage[11].close;
  assign close_slot = stage[11].in.slot;
  assign close_slot_ahead = stage[10].in.slot;
  assign close_count = stage[11].close_count;
  assign close_index = stage[11].close_index;
  assign close_dumps = stage[11].close_dumps;
  assign close_bit_sync = stage[11].old_bit_sync;
  assign close_sec_sync = stage[11].old_sec_sync;

`ifndef SYNTHESIS
  property p_slot_in_range;
    @(posedge clk) disable iff (!rst_n) issue_valid |-> 32'(issue.slot) < SLOTS;
  endproperty
  a_slot_in_range :
  assert property (p_slot_in_range);

  // A slave row never collects symbols
  property p_slave_no_packets;
    @(posedge clk) disable iff (!rst_n) stage_valid[11] && stage[11].in.slave |-> !stage[11].close &&
        !stage[11].word_write;
  endproperty
  a_slave_no_packets :
  assert property (p_slave_no_packets);

  property p_write_parity;
    @(posedge clk) disable iff (!rst_n) stage_valid[STAGES] |-> stage[STAGES].row_parity == ^stage[
        STAGES].row;
  endproperty
  a_write_parity :
  assert property (p_write_parity);

  property p_packet_count_bounded;
    @(posedge clk) disable iff (!rst_n) stage_valid[STAGES] |-> stage[STAGES].row.packet_count <
        6'(PACKET_SYMBOLS);
  endproperty
  a_packet_count_bounded :
  assert property (p_packet_count_bounded);
`endif

endmodule
