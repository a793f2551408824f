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
    input  logic       [             WORD_W-1:0]                       write_word,
    input  logic       [        AXIL_DATA_W-1:0]                       write_data,
    input  logic       [             WORD_W-1:0]                       read_word,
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

  typedef struct packed {
    logic tap;
    logic sec;
    logic coef;
    logic threshold;
    logic ratio;
    logic partner;
  } table_hit_t;

  function automatic table_hit_t decode(input logic [WORD_W-1:0] word);
    table_hit_t hit;
    hit.tap = word[WORD_W-1:6] == TAP_BASE[WORD_W-1:6];
    hit.sec = word[WORD_W-1:6] == SEC_BASE[WORD_W-1:6];
    hit.coef = word[WORD_W-1:7] == COEF_BASE[WORD_W-1:7];
    hit.threshold = word[WORD_W-1:4] == THRESHOLD_BASE[WORD_W-1:4];
    hit.ratio = word == BAND_RATIO_WORD;
    hit.partner = word[WORD_W-1:6] == PARTNER_BASE[WORD_W-1:6];
    return hit;
  endfunction

  table_hit_t write_hit;
  table_hit_t read_hit_flags;

  // The partner table is read as the 64 entries of its window, the reserved ones 0, so an index
  // past the last pair reads the same in simulation and in the netlist.
  logic [PARTNER_ENTRIES-1:0] enable_entries;
  logic [PARTNER_ENTRIES-1:0][PAIR_W-1:0] pair_entries;

  assign enable_entries = PARTNER_ENTRIES'(partner_enable);
  assign pair_entries = (PARTNER_ENTRIES * PAIR_W)'(partner_pair);

  assign write_hit = decode(write_word);
  assign read_hit_flags = decode(read_word);
  assign read_hit = |read_hit_flags;

  // Gold taps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_table <= '0;
    end else if (write_en && write_hit.tap) begin
      case (write_word[1:0])
        2'd0: tap_table[write_word[5:2]].taps1 <= write_data[LFSR_W-1:0];
        2'd1: tap_table[write_word[5:2]].taps2 <= write_data[LFSR_W-1:0];
        2'd2: tap_table[write_word[5:2]].length <= write_data[3:0];
        default: tap_table[write_word[5:2]].reset_count <= write_data[LFSR_W-1:0];
      endcase
    end
  end

  // Secondary codes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_table <= '0;
    end else if (write_en && write_hit.sec) begin
      if (write_word[2:0] < 3'(SEC_WORDS)) begin
        sec_table[write_word[5:3]].chips[{write_word[1:0], 5'd0}+:32] <= write_data;
      end else if (write_word[2:0] == 3'(SEC_WORDS)) begin
        sec_table[write_word[5:3]].length <= write_data[SEC_LEN_W-1:0];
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
      if (write_hit.coef) begin
        coef_sets[write_word[6:4]][write_word[3:0]] <= write_data;
      end
      if (write_hit.threshold) begin
        thresholds[write_word[3:0]] <= write_data;
      end
      if (write_hit.ratio) begin
        band_ratio <= write_data;
      end
    end
  end

  // Band partners
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partner_enable <= '0;
      partner_pair   <= '0;
    end else if (write_en && write_hit.partner && write_word[5:0] < 6'(NUM_PARTNERS)) begin
      partner_enable[write_word[5:0]] <= write_data[PARTNER_ENABLE_BIT];
      partner_pair[write_word[5:0]]   <= write_data[PAIR_W-1:0];
    end
  end

  // Read mux
  always_comb begin
    read_data = '0;
    if (read_hit_flags.tap) begin
      case (read_word[1:0])
        2'd0: read_data[LFSR_W-1:0] = tap_table[read_word[5:2]].taps1;
        2'd1: read_data[LFSR_W-1:0] = tap_table[read_word[5:2]].taps2;
        2'd2: read_data[3:0] = tap_table[read_word[5:2]].length;
        default: read_data[LFSR_W-1:0] = tap_table[read_word[5:2]].reset_count;
      endcase
    end
    if (read_hit_flags.sec) begin
      if (read_word[2:0] < 3'(SEC_WORDS)) begin
        read_data = sec_table[read_word[5:3]].chips[{read_word[1:0], 5'd0}+:32];
      end else if (read_word[2:0] == 3'(SEC_WORDS)) begin
        read_data[SEC_LEN_W-1:0] = sec_table[read_word[5:3]].length;
      end
    end
    if (read_hit_flags.coef) begin
      read_data = coef_sets[read_word[6:4]][read_word[3:0]];
    end
    if (read_hit_flags.threshold) begin
      read_data = thresholds[read_word[3:0]];
    end
    if (read_hit_flags.ratio) begin
      read_data = band_ratio;
    end
    if (read_hit_flags.partner) begin
      read_data[PARTNER_ENABLE_BIT] = enable_entries[read_word[5:0]];
      read_data[PAIR_W-1:0] = pair_entries[read_word[5:0]];
    end
  end

`ifndef SYNTHESIS
  property p_one_table_hit;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        read_hit_flags
    );
  endproperty

  a_one_table_hit :
  assert property (p_one_table_hit);
`endif

endmodule
