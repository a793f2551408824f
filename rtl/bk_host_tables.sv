// Channel tables of the host window 0x01000: Gold taps, secondary codes, coefficients, thresholds
module bk_host_tables
  import bk_pkg::*;
#(
    parameter type tap_entry_t = bk_tap_entry_t,
    parameter type sec_entry_t = bk_sec_entry_t,
    localparam int unsigned WORD_W = 10,
    localparam int unsigned NUM_PARTNERS = MAX_SLOTS / 2,
    localparam int unsigned PARTNER_ENTRIES = 64,
    localparam int unsigned PAIR_W = SLOT_W - 1
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       write_en,
    input  logic       [             WORD_W-1:0]                       word,
    input  logic       [             WORD_W-1:0]                       next_word,
    input  logic                                                       word_load,
    input  logic       [        AXIL_DATA_W-1:0]                       write_data,
    output logic       [        AXIL_DATA_W-1:0]                       read_data,
    output logic                                                       read_hit,
    output tap_entry_t [    NUM_TAP_ENTRIES-1:0]                       tap_table,
    output sec_entry_t [    NUM_SEC_ENTRIES-1:0]                       sec_table,
    output logic       [      NUM_COEF_SETS-1:0][COEF_WORDS-1:0][31:0] coef_sets,
    output logic       [NUM_THRESHOLD_WORDS-1:0][          31:0]       thresholds,
    output logic       [                   31:0]                       band_ratio,
    output logic       [       NUM_PARTNERS-1:0]                       partner_enable,
    output logic       [       NUM_PARTNERS-1:0][    PAIR_W-1:0]       partner_pair
);

  // Word map inside the window
  localparam logic [WORD_W-1:0] TAP_BASE = 10'h000;
  localparam logic [WORD_W-1:0] SEC_BASE = 10'h040;
  localparam logic [WORD_W-1:0] COEF_BASE = 10'h080;
  localparam logic [WORD_W-1:0] THRESHOLD_BASE = 10'h100;
  localparam logic [WORD_W-1:0] BAND_RATIO_WORD = 10'h110;
  localparam logic [WORD_W-1:0] PARTNER_BASE = 10'h140;
  localparam int unsigned SEC_WORDS = SEC_MAX_LEN / 32;
  localparam int unsigned PARTNER_ENABLE_BIT = 31;
  localparam int unsigned PARTNER_GROUPS = PARTNER_ENTRIES / 8;

  typedef struct packed {
    logic tap;
    logic sec;
    logic coef;
    logic threshold;
    logic ratio;
    logic partner;
  } table_hit_t;

  // One-hot selects of the word's fields
  typedef struct packed {
    table_hit_t  hit;
    logic [15:0] low_word;
    logic [7:0]  coef_set;
    logic [15:0] tap_entry;
    logic [3:0]  tap_field;
    logic [7:0]  entry_high;
    logic [7:0]  entry_low;
  } table_select_t;

  function automatic table_select_t select_of(input logic [WORD_W-1:0] word_in);
    table_select_t decoded;
    decoded.hit.tap = word_in[WORD_W-1:6] == TAP_BASE[WORD_W-1:6];
    decoded.hit.sec = word_in[WORD_W-1:6] == SEC_BASE[WORD_W-1:6];
    decoded.hit.coef = word_in[WORD_W-1:7] == COEF_BASE[WORD_W-1:7];
    decoded.hit.threshold = word_in[WORD_W-1:4] == THRESHOLD_BASE[WORD_W-1:4];
    decoded.hit.ratio = word_in == BAND_RATIO_WORD;
    decoded.hit.partner = word_in[WORD_W-1:6] == PARTNER_BASE[WORD_W-1:6];
    decoded.low_word = 16'd1 << word_in[3:0];
    decoded.coef_set = 8'd1 << word_in[6:4];
    decoded.tap_entry = 16'd1 << word_in[5:2];
    decoded.tap_field = 4'd1 << word_in[1:0];
    decoded.entry_high = 8'd1 << word_in[5:3];
    decoded.entry_low = 8'd1 << word_in[2:0];
    return decoded;
  endfunction

  // The selects are decoded as the bus engine loads the word, so reads and writes start from flops
  table_select_t select;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select <= select_of('0);
    end else if (word_load) begin
      select <= select_of(next_word);
    end
  end

  assign read_hit = select.hit != '0;

  // The partner table is read as the 64 entries of its window, the reserved ones 0, so an index
  // past the last pair reads the same in simulation and in the netlist.
  logic [PARTNER_ENTRIES-1:0] enable_entries;
  logic [PARTNER_ENTRIES-1:0][PAIR_W-1:0] pair_entries;

  assign enable_entries = PARTNER_ENTRIES'(partner_enable);
  assign pair_entries   = (PARTNER_ENTRIES * PAIR_W)'(partner_pair);

  // Gold taps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_table <= '0;
    end else if (write_en && select.hit.tap) begin
      for (int unsigned e = 0; e < NUM_TAP_ENTRIES; e++) begin
        if (select.tap_entry[e] && select.tap_field[0]) begin
          tap_table[e].taps1 <= write_data[LFSR_W-1:0];
        end
        if (select.tap_entry[e] && select.tap_field[1]) begin
          tap_table[e].taps2 <= write_data[LFSR_W-1:0];
        end
        if (select.tap_entry[e] && select.tap_field[2]) begin
          tap_table[e].length <= write_data[3:0];
        end
        if (select.tap_entry[e] && select.tap_field[3]) begin
          tap_table[e].reset_count <= write_data[LFSR_W-1:0];
        end
      end
    end
  end

  // Secondary codes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_table <= '0;
    end else if (write_en && select.hit.sec) begin
      for (int unsigned e = 0; e < NUM_SEC_ENTRIES; e++) begin
        for (int unsigned p = 0; p < SEC_WORDS; p++) begin
          if (select.entry_high[e] && select.entry_low[p]) begin
            sec_table[e].chips[p*32+:32] <= write_data;
          end
        end
        if (select.entry_high[e] && select.entry_low[SEC_WORDS]) begin
          sec_table[e].length <= write_data[SEC_LEN_W-1:0];
        end
      end
    end
  end

  // Coefficients, thresholds and band ratio
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_sets  <= '0;
      thresholds <= '0;
      band_ratio <= '0;
    end else if (write_en) begin
      for (int unsigned r = 0; r < NUM_COEF_SETS; r++) begin
        for (int unsigned c = 0; c < COEF_WORDS; c++) begin
          if (select.hit.coef && select.coef_set[r] && select.low_word[c]) begin
            coef_sets[r][c] <= write_data;
          end
        end
      end
      for (int unsigned c = 0; c < NUM_THRESHOLD_WORDS; c++) begin
        if (select.hit.threshold && select.low_word[c]) begin
          thresholds[c] <= write_data;
        end
      end
      if (select.hit.ratio) begin
        band_ratio <= write_data;
      end
    end
  end

  // Band partners
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partner_enable <= '0;
      partner_pair   <= '0;
    end else if (write_en && select.hit.partner) begin
      for (int unsigned p = 0; p < NUM_PARTNERS; p++) begin
        if (select.entry_high[p/8] && select.entry_low[p%8]) begin
          partner_enable[p] <= write_data[PARTNER_ENABLE_BIT];
          partner_pair[p]   <= write_data[PAIR_W-1:0];
        end
      end
    end
  end

  // Read mux
  // Every level is an AND-OR of one-hot selects. The entry of a table is picked first and its
  // field after, so no select fans out over a whole table.
  logic [AXIL_DATA_W-1:0] tap_read;
  logic [AXIL_DATA_W-1:0] sec_read;
  logic [AXIL_DATA_W-1:0] coef_read;
  logic [AXIL_DATA_W-1:0] threshold_read;
  logic [AXIL_DATA_W-1:0] partner_read;

  always_comb begin
    tap_entry_t tap_picked;
    tap_picked = '0;
    for (int unsigned e = 0; e < NUM_TAP_ENTRIES; e++) begin
      tap_picked = tap_picked | (select.tap_entry[e] ? tap_table[e] : '0);
    end
    tap_read = '0;
    tap_read[LFSR_W-1:0] = (select.tap_field[0] ? tap_picked.taps1 : '0) |
        (select.tap_field[1] ? tap_picked.taps2 : '0) |
        (select.tap_field[3] ? tap_picked.reset_count : '0);
    tap_read[3:0] = tap_read[3:0] | (select.tap_field[2] ? tap_picked.length : '0);
  end

  always_comb begin
    sec_entry_t sec_picked;
    sec_picked = '0;
    for (int unsigned e = 0; e < NUM_SEC_ENTRIES; e++) begin
      sec_picked = sec_picked | (select.entry_high[e] ? sec_table[e] : '0);
    end
    sec_read = '0;
    for (int unsigned p = 0; p < SEC_WORDS; p++) begin
      sec_read = sec_read | (select.entry_low[p] ? sec_picked.chips[p*32+:32] : '0);
    end
    sec_read[SEC_LEN_W-1:0] = sec_read[SEC_LEN_W-1:0] |
        (select.entry_low[SEC_WORDS] ? sec_picked.length : '0);
  end

  always_comb begin
    logic [NUM_COEF_SETS-1:0][31:0] coef_row;
    coef_row = '0;
    threshold_read = '0;
    for (int unsigned c = 0; c < COEF_WORDS; c++) begin
      for (int unsigned r = 0; r < NUM_COEF_SETS; r++) begin
        coef_row[r] = coef_row[r] | (select.low_word[c] ? coef_sets[r][c] : '0);
      end
    end
    for (int unsigned c = 0; c < NUM_THRESHOLD_WORDS; c++) begin
      threshold_read = threshold_read | (select.low_word[c] ? thresholds[c] : '0);
    end
    coef_read = '0;
    for (int unsigned r = 0; r < NUM_COEF_SETS; r++) begin
      coef_read = coef_read | (select.coef_set[r] ? coef_row[r] : '0);
    end
  end

  always_comb begin
    logic [7:0] enable_group;
    logic [7:0][PAIR_W-1:0] pair_group;
    enable_group = '0;
    pair_group   = '0;
    for (int unsigned h = 0; h < PARTNER_GROUPS; h++) begin
      for (int unsigned l = 0; l < 8; l++) begin
        enable_group[l] = enable_group[l] | (select.entry_high[h] && enable_entries[h*8+l]);
        pair_group[l]   = pair_group[l] | (select.entry_high[h] ? pair_entries[h*8+l] : '0);
      end
    end
    partner_read = '0;
    for (int unsigned l = 0; l < 8; l++) begin
      partner_read[PARTNER_ENABLE_BIT] = partner_read[PARTNER_ENABLE_BIT] |
          (select.entry_low[l] && enable_group[l]);
      partner_read[PAIR_W-1:0] = partner_read[PAIR_W-1:0] |
          (select.entry_low[l] ? pair_group[l] : '0);
    end
  end

  assign read_data = (select.hit.tap ? tap_read : '0) | (select.hit.sec ? sec_read : '0) |
      (select.hit.coef ? coef_read : '0) | (select.hit.threshold ? threshold_read : '0) |
      (select.hit.ratio ? band_ratio : '0) | (select.hit.partner ? partner_read : '0);

`ifndef SYNTHESIS
  property p_one_table_hit;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        select.hit
    );
  endproperty

  a_one_table_hit :
  assert property (p_one_table_hit);

  a_selects_of_word :
  assert property (@(posedge clk) disable iff (!rst_n) select == select_of(word));
`endif

endmodule
