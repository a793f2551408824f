// Types, tables and helpers shared by the lock detector and the integrity manager
package bk_integ_pkg;
  import bk_pkg::*;

  // The lock detector and the integrity manager each use part of what is here
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned LOG_W = 13;
  localparam int unsigned SYNC_BITS = 128;
  localparam int unsigned HIST_BINS = 20;
  localparam int unsigned HIST_BIN_W = 6;
  localparam int unsigned SYM_SUM_W = 38;
  localparam int unsigned PACKET_SYMBOLS = 48;
  localparam int unsigned PACKET_WORDS = 6;
  localparam int unsigned EVENTS_PER_JOB = 6;
  localparam int unsigned NUM_PARTNERS = MAX_SLOTS / 2;
  localparam int unsigned PAIR_W = SLOT_W - 1;

  // Threshold word fields
  typedef struct packed {
    logic signed [15:0] pli_lock;
    logic signed [15:0] pli_drop;
    logic [3:0] pli_shift;
    logic [3:0] mag_shift;
    logic [3:0] dev_shift;
    logic [7:0] cn0_dumps;
    logic [15:0] power_drop;
    logic [15:0] power_ok;
    logic [15:0] freq_lock;
    logic [7:0] freq_dumps;
    logic [4:0] bit_periods;
    logic [5:0] bit_edges;
    logic [7:0] sec_errors;
    logic [15:0] innov;
    logic [15:0] relock;
    logic [7:0] recover_dumps;
    logic [7:0] loss_dumps;
    logic [7:0] lock_dumps;
    logic [15:0] pull_in_dumps;
    logic [31:0] band_tol;
  } bk_limits_t;

  function automatic bk_limits_t unpack_limits(input logic [8:0][31:0] words);
    bk_limits_t l;
    l.pli_lock = words[0][15:0];
    l.pli_drop = words[0][31:16];
    l.pli_shift = words[1][3:0];
    l.mag_shift = words[1][7:4];
    l.dev_shift = words[1][11:8];
    l.cn0_dumps = words[1][23:16];
    l.power_drop = words[2][15:0];
    l.power_ok = words[2][31:16];
    l.freq_lock = words[3][15:0];
    l.freq_dumps = words[3][23:16];
    l.bit_periods = words[4][4:0];
    l.bit_edges = words[4][13:8];
    l.sec_errors = words[4][23:16];
    l.innov = words[5][15:0];
    l.relock = words[5][31:16];
    l.recover_dumps = words[6][7:0];
    l.loss_dumps = words[6][15:8];
    l.lock_dumps = words[6][23:16];
    l.pull_in_dumps = words[7][15:0];
    l.band_tol = words[8];
    return l;
  endfunction

  // Chain copy of the loop and sync fields of a single's or master's config
  typedef struct packed {
    logic [PERIODS_W-1:0] periods;
    logic sec_enable;
    logic [SEC_INDEX_W-1:0] sec_index;
    logic [COEF_SET_W-1:0] pull_in_set;
    logic [COEF_SET_W-1:0] track_set;
  } bk_chain_cfg_t;

  // Job context from the head to the tail
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic pair;
    logic [GEN_W-1:0] generation;
    logic [SAMPLE_INDEX_W-1:0] index;
    logic [PERIODS_W-1:0] periods;
    logic [21:0] samples;
    logic degraded;
    logic signed [ACC_W-1:0] prompt_i;
    logic [SEC_LEN_W-1:0] sec_count;
    logic signed [CARR_FREQ_W-1:0] carr_freq;
    logic [CODE_RATE_W-1:0] code_rate;
    logic [PERIODS_W-1:0] cfg_periods;
    logic sec_enable;
    logic [SEC_INDEX_W-1:0] sec_index;
    bk_loop_mode_e mode;
    bk_loop_mode_e rel_mode;
    logic master_restart;
    logic slave_restart;
    logic [2:0] master_state;
    logic [2:0] slave_state;
    logic master_parity;
    logic slave_parity;
    logic band_slip;
    logic slave_pli_hold;
    logic master_entry_bad;
    logic slave_entry_bad;
  } bk_ctx_t;

  // One part of a job (master, single or slave) as it enters the lock pipeline
  typedef struct packed {
    logic tag;
    logic slave;
    logic [SLOT_W-1:0] slot;
    logic restart;
    logic [2:0] head_state;
    logic pli_hold;
    logic [31:0] mag;
    logic signed [15:0] disc;
    logic signed [15:0] freq_disc;
    logic signed [ACC_W-1:0] prompt_i;
    logic [PERIODS_W-1:0] periods;
    logic [21:0] samples;
    logic degraded;
    logic [SEC_LEN_W-1:0] sec_count;
    logic sec_enable;
    logic [SEC_INDEX_W-1:0] sec_index;
    logic [PERIODS_W-1:0] cfg_periods;
    logic [SAMPLE_INDEX_W-1:0] index;
  } bk_lock_part_t;

  // Lock results of one part
  typedef struct packed {
    logic phase_lock;
    logic pli_drop;
    logic power_drop;
    logic power_ok;
    logic [15:0] cn0;
    logic row_bad;
  } bk_part_result_t;

  // Lock result of a job, as the tail takes it
  typedef struct packed {
    bk_ctx_t ctx;
    logic signed [CARR_FREQ_W-1:0] carr_freq;
    logic [CODE_RATE_W-1:0] code_rate;
    logic signed [CARR_FREQ_W-1:0] rel_freq;
    logic signed [CARR_FREQ_W-1:0] rel_phase_step;
    logic signed [15:0] rel_disc;
    logic loop_state_error;
    bk_part_result_t master;
    bk_part_result_t slave;
    logic freq_lock;
    logic bit_sync;
    logic sec_sync;
    logic sync;
    logic [PERIODS_W-1:0] epoch_adjust;
    logic [SEC_LEN_W-1:0] sec_adjust;
  } bk_lock_result_t;

  // Status table entry
  typedef struct packed {
    bk_role_e role;
    logic [2:0] state;
    logic [GEN_W-1:0] generation;
    logic valid;
    logic phase_lock;
    logic freq_lock;
    logic bit_sync;
    logic sec_sync;
    logic [15:0] cn0;
    logic [31:0] slip_count;
    logic slip;
    logic dirty;
    logic locked;
    logic [SAMPLE_INDEX_W-1:0] lock_start;
    logic [SAMPLE_INDEX_W-1:0] stamp;
    logic [7:0] good;
    logic [7:0] bad;
    logic [15:0] dwell;
    logic seed_due;
    logic seed_skip;
    logic [SAMPLE_INDEX_W-1:0] reacq_index;
  } bk_status_entry_t;

  localparam int unsigned STATUS_W = $bits(bk_status_entry_t);

  // Even parity of a status entry in groups of 19 bits, which keeps each check tree short. The 13
  // parity bits and the 243-bit entry fill the four macro columns of 64 bits exactly.
  localparam int unsigned STATUS_PARITY_W = 13;
  localparam int unsigned STATUS_GROUP_W = (STATUS_W + STATUS_PARITY_W - 1) / STATUS_PARITY_W;

  function automatic logic [STATUS_PARITY_W-1:0] status_parity(input bk_status_entry_t entry);
    logic [STATUS_PARITY_W*STATUS_GROUP_W-1:0] wide;
    logic [STATUS_PARITY_W-1:0] p;
    wide = (STATUS_PARITY_W * STATUS_GROUP_W)'(entry);
    for (int g = 0; g < STATUS_PARITY_W; g++) begin
      p[g] = ^wide[g*STATUS_GROUP_W+:STATUS_GROUP_W];
    end
    return p;
  endfunction

  // Status table readers, highest priority first
  typedef enum logic [2:0] {
    READER_TAIL = 3'd0,
    READER_HEAD = 3'd1,
    READER_BAND = 3'd2,
    READER_MEAS = 3'd3,
    READER_HOST = 3'd4
  } bk_reader_e;

  localparam int unsigned NUM_READERS = 5;

  // Sample indices compared modulo 2^48: a at or before b
  //
  // The sign of b - a is its top bit with the borrow from the bits below, and that borrow is a
  // plain compare. The compare is made of two halves, so that each is a short chain, and a test
  // that spans two cycles registers the parts and joins them in the second.
  localparam int unsigned ORDER_SPLIT = 24;

  typedef struct packed {
    logic top_differ;
    logic high_less;
    logic high_equal;
    logic low_less;
  } bk_order_parts_t;

  function automatic bk_order_parts_t order_parts(input logic [SAMPLE_INDEX_W-1:0] a,
                                                  input logic [SAMPLE_INDEX_W-1:0] b);
    bk_order_parts_t p;
    p.top_differ = b[SAMPLE_INDEX_W-1] ^ a[SAMPLE_INDEX_W-1];
    p.high_less  = b[SAMPLE_INDEX_W-2:ORDER_SPLIT] < a[SAMPLE_INDEX_W-2:ORDER_SPLIT];
    p.high_equal = b[SAMPLE_INDEX_W-2:ORDER_SPLIT] == a[SAMPLE_INDEX_W-2:ORDER_SPLIT];
    p.low_less   = b[ORDER_SPLIT-1:0] < a[ORDER_SPLIT-1:0];
    return p;
  endfunction

  function automatic logic parts_at_or_before(input bk_order_parts_t p);
    return !(p.top_differ ^ (p.high_less || (p.high_equal && p.low_less)));
  endfunction

  function automatic logic at_or_before(input logic [SAMPLE_INDEX_W-1:0] a,
                                        input logic [SAMPLE_INDEX_W-1:0] b);
    return parts_at_or_before(order_parts(a, b));
  endfunction

  // Position of the leading one, 0 for zero
  function automatic logic [4:0] lead_one(input logic [31:0] x);
    logic [4:0] p;
    p = '0;
    for (int i = 0; i < 32; i++) begin
      if (x[i]) p = 5'(i);
    end
    return p;
  endfunction

  // Six bits below the leading one
  function automatic logic [5:0] mantissa(input logic [31:0] x, input logic [4:0] p);
    return 6'({x, 6'b0} >> p);
  endfunction

  // round(256 * log2(1 + (i + 0.5) / 64))
  function automatic logic [7:0] log_table(input logic [5:0] i);
    logic [7:0] t;
    case (i)
      6'd0: t = 8'd3;
      6'd1: t = 8'd9;
      6'd2: t = 8'd14;
      6'd3: t = 8'd20;
      6'd4: t = 8'd25;
      6'd5: t = 8'd30;
      6'd6: t = 8'd36;
      6'd7: t = 8'd41;
      6'd8: t = 8'd46;
      6'd9: t = 8'd51;
      6'd10: t = 8'd56;
      6'd11: t = 8'd61;
      6'd12: t = 8'd66;
      6'd13: t = 8'd71;
      6'd14: t = 8'd75;
      6'd15: t = 8'd80;
      6'd16: t = 8'd85;
      6'd17: t = 8'd89;
      6'd18: t = 8'd94;
      6'd19: t = 8'd98;
      6'd20: t = 8'd103;
      6'd21: t = 8'd107;
      6'd22: t = 8'd111;
      6'd23: t = 8'd116;
      6'd24: t = 8'd120;
      6'd25: t = 8'd124;
      6'd26: t = 8'd128;
      6'd27: t = 8'd132;
      6'd28: t = 8'd136;
      6'd29: t = 8'd140;
      6'd30: t = 8'd144;
      6'd31: t = 8'd148;
      6'd32: t = 8'd152;
      6'd33: t = 8'd155;
      6'd34: t = 8'd159;
      6'd35: t = 8'd163;
      6'd36: t = 8'd167;
      6'd37: t = 8'd170;
      6'd38: t = 8'd174;
      6'd39: t = 8'd178;
      6'd40: t = 8'd181;
      6'd41: t = 8'd185;
      6'd42: t = 8'd188;
      6'd43: t = 8'd192;
      6'd44: t = 8'd195;
      6'd45: t = 8'd198;
      6'd46: t = 8'd202;
      6'd47: t = 8'd205;
      6'd48: t = 8'd208;
      6'd49: t = 8'd212;
      6'd50: t = 8'd215;
      6'd51: t = 8'd218;
      6'd52: t = 8'd221;
      6'd53: t = 8'd224;
      6'd54: t = 8'd228;
      6'd55: t = 8'd231;
      6'd56: t = 8'd234;
      6'd57: t = 8'd237;
      6'd58: t = 8'd240;
      6'd59: t = 8'd243;
      6'd60: t = 8'd246;
      6'd61: t = 8'd249;
      6'd62: t = 8'd252;
      default: t = 8'd255;
    endcase
    return t;
  endfunction

  // LOG2 from a leading-one position found a stage earlier
  function automatic logic [LOG_W-1:0] log2_finish(input logic [31:0] x, input logic [4:0] p);
    if (x == '0) return '0;
    return {p, log_table(mantissa(x, p))};
  endfunction

  // round(16384 * cos(2 * pi * (i + 0.5) / 128)); the second half mirrors the first with a sign
  function automatic logic signed [15:0] pli_table(input logic [5:0] i);
    logic [14:0] t;
    logic [ 4:0] k;
    k = i[5] ? ~i[4:0] : i[4:0];
    case (k)
      5'd0: t = 15'd16379;
      5'd1: t = 15'd16340;
      5'd2: t = 15'd16261;
      5'd3: t = 15'd16143;
      5'd4: t = 15'd15986;
      5'd5: t = 15'd15791;
      5'd6: t = 15'd15557;
      5'd7: t = 15'd15286;
      5'd8: t = 15'd14978;
      5'd9: t = 15'd14635;
      5'd10: t = 15'd14256;
      5'd11: t = 15'd13842;
      5'd12: t = 15'd13395;
      5'd13: t = 15'd12916;
      5'd14: t = 15'd12406;
      5'd15: t = 15'd11866;
      5'd16: t = 15'd11297;
      5'd17: t = 15'd10702;
      5'd18: t = 15'd10080;
      5'd19: t = 15'd9434;
      5'd20: t = 15'd8765;
      5'd21: t = 15'd8076;
      5'd22: t = 15'd7366;
      5'd23: t = 15'd6639;
      5'd24: t = 15'd5897;
      5'd25: t = 15'd5139;
      5'd26: t = 15'd4370;
      5'd27: t = 15'd3590;
      5'd28: t = 15'd2801;
      5'd29: t = 15'd2006;
      5'd30: t = 15'd1205;
      default: t = 15'd402;
    endcase
    return i[5] ? -$signed({1'b0, t}) : $signed({1'b0, t});
  endfunction

  // Restoring remainder steps from bit high down to bit low
  //
  // The remainder never leaves 8 bits, so a shifted divisor with a high bit set never fits, and
  // each step is one 8-bit subtraction whose borrow decides it.
  function automatic logic [7:0] rem_steps(input logic [7:0] value, input logic [7:0] divisor,
                                           input int unsigned high, input int unsigned low);
    logic [ 7:0] r;
    logic [15:0] shifted;
    logic [ 8:0] difference;
    r = value;
    for (int i = 7; i >= 0; i--) begin
      if (i <= int'(high) && i >= int'(low)) begin
        shifted = {8'b0, divisor} << i;
        difference = {1'b0, r} - {1'b0, shifted[7:0]};
        if (shifted[15:8] == '0 && !difference[8]) r = difference[7:0];
      end
    end
    return r;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
