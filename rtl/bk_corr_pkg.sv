// Types and helpers shared inside the tracking unit
package bk_corr_pkg;
  import bk_pkg::*;

  localparam int unsigned SAMPLES_W = 22;
  localparam int unsigned PHASE_INDEX_W = 6;
  localparam int unsigned TRIG_W = 6;
  localparam int unsigned PRODUCT_W = 10;
  localparam int unsigned WIPE_W = 11;
  localparam int unsigned TABLE_ID_W = 3;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned STEP_BLOCK_W = 5;
  localparam int unsigned CODE_RAM_W = CODE_WORD_CHIPS + 2;
  localparam int unsigned WORDS_PER_CODE = MEM_CODE_CHIPS / CODE_WORD_CHIPS;
  localparam int unsigned PERIODS_MAX = (1 << PERIODS_W) - 1;
  localparam int unsigned SPACING_MAX = 16;
  localparam int unsigned LATE_DETAIL_W = 16;

  typedef enum logic [TABLE_ID_W-1:0] {
    TABLE_STATE   = 3'd0,
    TABLE_CONFIG  = 3'd1,
    TABLE_SHADOW  = 3'd2,
    TABLE_UPDATE  = 3'd3,
    TABLE_RESTART = 3'd4
  } table_e;

  typedef struct packed {
    logic signed [ACC_W-1:0] early_i;
    logic signed [ACC_W-1:0] early_q;
    logic signed [ACC_W-1:0] prompt_i;
    logic signed [ACC_W-1:0] prompt_q;
    logic signed [ACC_W-1:0] late_i;
    logic signed [ACC_W-1:0] late_q;
  } accs_t;

  // Window bits: [0] chip n - 1, [1] chip n, [2] chip n + 1
  typedef struct packed {
    logic [CARR_PHASE_W-1:0] carr_phase;
    logic signed [CARR_FREQ_W-1:0] carr_freq;
    logic [CHIP_W-1:0] chip;
    logic [CHIP_FRAC_W-1:0] chip_frac;
    logic [CODE_RATE_W-1:0] code_rate;
    logic [2:0] window;
    logic [LFSR_W-1:0] lfsr1;
    logic [LFSR_W-1:0] lfsr2;
    logic [LFSR_W-1:0] lfsr1_count;
    logic [PERIODS_W-1:0] periods_done;
    logic [PERIODS_W-1:0] periods_integrated;
    logic [SAMPLES_W-1:0] samples;
    logic [SEC_LEN_W-1:0] sec_count;
    logic sec_sync;
    logic full_periods;
    logic signed [REL_PHASE_W-1:0] rel_phase;
    logic signed [CARR_FREQ_W-1:0] rel_freq;
    accs_t acc;
    logic [GEN_W-1:0] generation;
    logic degraded;
    logic restarted;
  } slot_state_t;

  typedef struct packed {
    logic [GEN_W-1:0] generation;
    logic [SAMPLE_INDEX_W-1:0] apply_index;
    logic signed [CARR_FREQ_W-1:0] carr_freq;
    logic [CODE_RATE_W-1:0] code_rate;
    logic signed [CARR_FREQ_W-1:0] rel_freq;
    logic signed [CARR_FREQ_W-1:0] rel_phase_step;
    logic [PERIODS_W-1:0] epoch_adjust;
    logic [SEC_LEN_W-1:0] sec_adjust;
    logic sec_sync;
    logic full_periods;
  } update_entry_t;

  typedef struct packed {
    logic [GEN_W-1:0] generation;
    logic [SAMPLE_INDEX_W-1:0] apply_index;
    logic signed [CARR_FREQ_W-1:0] carr_freq;
    logic [CODE_RATE_W-1:0] code_rate;
  } restart_entry_t;

  // Per-slot flags as a lane sees them in the read cycle
  typedef struct packed {
    bk_role_e role;
    logic run;
    logic pending;
    logic pair_pending;
    logic restart_pending;
    logic update_pending;
    logic [GEN_W-1:0] generation;
  } slot_flags_t;

  // What a lane asks of the flags at S6 of a visit
  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] offset;
    logic clear_pending;
    logic clear_restart;
    logic record_update;
    bk_role_e role;
    logic run;
    logic set_back;
    logic [GEN_W-1:0] generation;
  } flag_update_t;

  // A generation set back by one lane, as announced
  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0] generation;
  } setback_t;

  // Entry writes from the ingress side into one lane
  typedef struct packed {
    logic shadow_even_we;
    logic shadow_odd_we;
    logic pair_shadow_we;
    logic [SLOT_W-2:0] shadow_addr;
    bk_slot_cfg_t own_shadow;
    bk_slot_cfg_t pair_shadow;
    logic update_we;
    logic [SLOT_W-1:0] update_offset;
    update_entry_t update;
    logic restart_we;
    logic [SLOT_W-1:0] restart_offset;
    restart_entry_t restart;
    logic restart_parity;
  } entry_write_t;

  // A visit after its tables are read and checked (S2)
  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] offset;
    logic [SAMPLE_INDEX_W-1:0] index;
    logic blank;
    logic snap;
    bk_iq_t [NUM_STREAMS-1:0] stream;
    slot_flags_t flags;
    bk_role_e next_role;
    slot_state_t state;
    bk_slot_cfg_t active;
    bk_slot_cfg_t own_shadow;
    bk_slot_cfg_t pair_shadow;
    bk_slot_cfg_t reload;
    update_entry_t update;
    restart_entry_t restart;
    logic state_bad;
    logic config_bad;
    logic update_bad;
    logic restart_bad;
    logic own_shadow_bad;
    logic pair_shadow_bad;
    logic reload_bad;
    logic update_due;
    logic update_late;
    logic [LATE_DETAIL_W-1:0] late_samples;
    logic update_current;
    logic restart_due;
    logic from_master;
  } checked_t;

  // A visit from S3 on: what it runs on and what it still has to decide
  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] offset;
    logic [SAMPLE_INDEX_W-1:0] index;
    logic blank;
    logic snap;
    bk_iq_t sample;
    bk_role_e role;
    logic run;
    logic run_code;
    logic run_slave;
    logic hold;
    logic pair;
    logic fill;
    logic zeroed;
    logic update_applied;
    logic signed [CARR_FREQ_W-1:0] update_rel_freq;
    logic signed [CARR_FREQ_W-1:0] rel_step;
    bk_slot_cfg_t cfg;
    slot_state_t st;
    logic own_end;
    logic pair_pending;
    logic pair_end;
    logic pair_now;
    logic own_shadow_bad;
    logic pair_shadow_bad;
    bk_slot_cfg_t own_shadow;
    bk_slot_cfg_t pair_shadow;
    logic clear_pending;
    logic clear_restart;
    logic set_back;
    logic record_update;
  } visit_t;

  // A visit's dump decision and its end-of-visit commit
  typedef struct packed {
    logic dump;
    logic [PERIODS_W-1:0] periods;
    logic [SAMPLES_W-1:0] samples;
    logic [SEC_LEN_W-1:0] sec_used;
  } dump_info_t;

  typedef struct packed {
    logic zero;
    logic slave_init;
    logic signed [CARR_FREQ_W-1:0] rel_freq;
  } end_info_t;

  // Events a visit raises in S3
  typedef struct packed {
    logic state_parity;
    logic shadow_bad;
    table_e table_id;
    logic late;
    logic [LATE_DETAIL_W-1:0] late_samples;
    logic discard;
  } visit_events_t;

  // Quarter wave of the carrier table, see the tracking specification
  function automatic logic signed [TRIG_W-1:0] quarter_cos(input logic [3:0] index);
    logic signed [TRIG_W-1:0] value;
    unique case (index)
      4'd0: value = 6'sd31;
      4'd1: value = 6'sd31;
      4'd2: value = 6'sd30;
      4'd3: value = 6'sd29;
      4'd4: value = 6'sd28;
      4'd5: value = 6'sd27;
      4'd6: value = 6'sd25;
      4'd7: value = 6'sd23;
      4'd8: value = 6'sd21;
      4'd9: value = 6'sd18;
      4'd10: value = 6'sd16;
      4'd11: value = 6'sd13;
      4'd12: value = 6'sd10;
      4'd13: value = 6'sd8;
      4'd14: value = 6'sd5;
      default: value = 6'sd2;
    endcase
    return value;
  endfunction

  // COS[i] from the quarter wave: COS[31 - i] = -COS[i], COS[63 - i] = COS[i]
  function automatic logic signed [TRIG_W-1:0] carrier_cos(input logic [PHASE_INDEX_W-1:0] index);
    logic [3:0] folded;
    logic negate;
    unique case (index[5:4])
      2'd0: begin
        folded = index[3:0];
        negate = 1'b0;
      end
      2'd1: begin
        folded = ~index[3:0];
        negate = 1'b1;
      end
      2'd2: begin
        folded = index[3:0];
        negate = 1'b1;
      end
      default: begin
        folded = ~index[3:0];
        negate = 1'b0;
      end
    endcase
    return negate ? -quarter_cos(folded) : quarter_cos(folded);
  endfunction

  function automatic logic signed [TRIG_W-1:0] carrier_sin(input logic [PHASE_INDEX_W-1:0] index);
    return carrier_cos(index - PHASE_INDEX_W'(16));
  endfunction

  // Gold register step: shift right, parity of state and taps into the top stage
  function automatic logic [LFSR_W-1:0] lfsr_step(
      input logic [LFSR_W-1:0] state, input logic [LFSR_W-1:0] taps, input logic [LFSR_W-1:0] mask,
      input logic [LFSR_W-1:0] top);
    logic feedback;
    feedback = ^(state & taps & mask);
    return ((state & mask) >> 1) & ~top | (feedback ? top : '0);
  endfunction

  // Register length n clamped to 2..14, as a mask of n bits and its top bit
  function automatic logic [LFSR_W-1:0] lfsr_mask(input logic [3:0] length);
    logic [3:0] n;
    n = length < 4'd2 ? 4'd2 : (length > 4'(LFSR_W) ? 4'(LFSR_W) : length);
    return LFSR_W'((32'd1 << n) - 1);
  endfunction

  function automatic logic [LFSR_W-1:0] lfsr_top(input logic [3:0] length);
    logic [3:0] n;
    n = length < 4'd2 ? 4'd2 : (length > 4'(LFSR_W) ? 4'(LFSR_W) : length);
    return LFSR_W'(32'd1 << (n - 1));
  endfunction

  // Parity of each 64-bit part of a word of up to 576 bits. Wide parity trees are split this way
  // across a register, because synthesis builds them from chains of full adders that miss the clock.
  localparam int unsigned PARITY_PART_W = 64;
  localparam int unsigned PARITY_PARTS = 9;
  localparam int unsigned PARITY_WORD_W = PARITY_PART_W * PARITY_PARTS;

  function automatic logic [PARITY_PARTS-1:0] part_parity(input logic [PARITY_WORD_W-1:0] word);
    logic [PARITY_PARTS-1:0] parts;
    for (int unsigned p = 0; p < PARITY_PARTS; p++) begin
      parts[p] = ^word[p*PARITY_PART_W+:PARITY_PART_W];
    end
    return parts;
  endfunction

  // 33-bit sum with its carries formed by a prefix network of generate and propagate terms. Synthesis
  // builds a plain add, and a carry select too, as one ripple, which misses the clock in the lanes.
  function automatic logic [32:0] prefix_sum(input logic [32:0] a, input logic [32:0] b);
    logic [32:0] generate_bits;
    logic [32:0] propagate_bits;
    logic [32:0] sum;
    generate_bits  = a & b;
    propagate_bits = a ^ b;
    for (int unsigned distance = 1; distance < 33; distance = distance * 2) begin
      for (int unsigned i = 32; i >= distance; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-distance]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-distance];
      end
    end
    sum = a ^ b;
    for (int unsigned i = 1; i < 33; i++) begin
      sum[i] = sum[i] ^ generate_bits[i-1];
    end
    return sum;
  endfunction

  function automatic logic [31:0] prefix_add(input logic [31:0] a, input logic [31:0] b);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [32:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    sum = prefix_sum({1'b0, a}, {1'b0, b});
    return sum[31:0];
  endfunction

  // Whether a + b equals c in CHIP_W bits, without a carry chain: the carries that c implies must be
  // those that a and b make
  function automatic logic sum_equals(input logic [CHIP_W-1:0] a, input logic [CHIP_W-1:0] b,
                                      input logic [CHIP_W-1:0] c);
    return (a ^ b ^ c) == CHIP_W'(((a & b) | ((a | b) & ~c)) << 1);
  endfunction

  function automatic logic [1:0] code_parity(input logic [CODE_WORD_CHIPS-1:0] chips);
    return {^chips[31:16], ^chips[15:0]};
  endfunction

  // Lane and offset of a slot without a divider
  function automatic logic [LANE_W-1:0] lane_of(input logic [SLOT_W-1:0] slot,
                                                input int unsigned slots_per_lane);
    logic [LANE_W-1:0] lane;
    lane = '0;
    for (int unsigned l = 1; l < (1 << LANE_W); l++) begin
      if (32'(slot) >= l * slots_per_lane) begin
        lane = LANE_W'(l);
      end
    end
    return lane;
  endfunction

  function automatic logic [SLOT_W-1:0] offset_of(input logic [SLOT_W-1:0] slot,
                                                  input int unsigned slots_per_lane);
    return SLOT_W'(32'(slot) - 32'(lane_of(slot, slots_per_lane)) * slots_per_lane);
  endfunction

endpackage
