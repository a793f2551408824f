// Acquisition code source: a Gold pair or a 4,096-chip copy of one memory code
//
// A copy reads the 128 words of one code from a lane's code RAM in the cycles that bk_code grants,
// and stores them in a flop buffer. The source then walks the code one chip per advance, from the
// buffer or from its own Gold registers, and holds the current chip in a register.
module bk_code_acq
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    parameter type tap_entry_t = bk_tap_entry_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  tap_entry_t   [NUM_TAP_ENTRIES-1:0] tap_table,
    // Copy control
    input  logic                               copy_start,
    input  logic         [         LANE_W-1:0] copy_lane,
    input  logic         [    TAP_INDEX_W-1:0] copy_code,
    output logic                               copy_busy,
    output logic                               copy_error,
    // Reads of the code RAMs
    output logic                               read_request,
    output logic         [         LANE_W-1:0] read_lane,
    output logic         [    CODE_ADDR_W-1:0] read_addr,
    input  logic                               read_grant,
    input  logic         [CODE_WORD_CHIPS-1:0] read_chips,
    input  logic                               read_parity_error,
    // Chip source
    input  bk_code_src_e                       code_src,
    input  logic         [    TAP_INDEX_W-1:0] code_index,
    input  logic         [         CHIP_W-1:0] code_length,
    input  logic         [         LFSR_W-1:0] lfsr1_init,
    input  logic         [         LFSR_W-1:0] lfsr2_init,
    input  logic                               code_restart,
    input  logic                               code_advance,
    output logic                               code_chip
);

  localparam int unsigned WORD_W = $clog2(WORDS_PER_CODE);
  localparam int unsigned BIT_W = $clog2(CODE_WORD_CHIPS);
  localparam int unsigned POSITION_W = $clog2(MEM_CODE_CHIPS);

  // Copy engine
  logic [LANE_W-1:0] copy_lane_q;
  logic [TAP_INDEX_W-1:0] copy_code_q;
  logic copy_live;
  logic [WORD_W:0] issued;
  logic [WORD_W:0] stored;
  logic [WORD_W-1:0] return_word;
  logic [CODE_WORD_CHIPS-1:0] buffer[WORDS_PER_CODE];

  assign read_request = copy_busy && !issued[WORD_W];
  assign read_lane = copy_lane_q;
  assign read_addr = {copy_code_q, issued[WORD_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_busy <= 1'b0;
      copy_error <= 1'b0;
      copy_lane_q <= '0;
      copy_code_q <= '0;
      issued <= '0;
      stored <= '0;
      return_word <= '0;
    end else if (copy_start) begin
      copy_busy <= 1'b1;
      copy_error <= 1'b0;
      copy_lane_q <= copy_lane;
      copy_code_q <= copy_code;
      issued <= '0;
      stored <= '0;
    end else begin
      if (read_request && read_grant) begin
        issued <= issued + 1'b1;
        return_word <= issued[WORD_W-1:0];
      end
      if (copy_live) begin
        stored <= stored + 1'b1;
        copy_error <= copy_error || read_parity_error;
        if (stored == (WORD_W + 1)'(WORDS_PER_CODE - 1)) begin
          copy_busy <= 1'b0;
        end
      end
    end
  end

  // A start drops a read still in flight, so only returns of the current copy are stored
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_live <= 1'b0;
    end else begin
      copy_live <= read_request && read_grant && !copy_start;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_live && !copy_start) begin
      buffer[return_word] <= read_chips;
    end
  end

  // Chip source: the position after the next advance is kept ready in a register
  tap_entry_t taps;
  logic [LFSR_W-1:0] mask;
  logic [LFSR_W-1:0] top;
  logic [LFSR_W-1:0] init1;
  logic [LFSR_W-1:0] init2;
  logic [CHIP_W-1:0] position_next;
  logic [CHIP_W-1:0] following;
  logic [CHIP_W:0] following_plus_one;
  logic [CHIP_W-1:0] following_next;
  logic [LFSR_W-1:0] reg1;
  logic [LFSR_W-1:0] reg2;
  logic [LFSR_W-1:0] count1;
  logic [LFSR_W-1:0] count_plus_one;
  logic [LFSR_W-1:0] reg1_next;
  logic [LFSR_W-1:0] reg2_next;
  logic [LFSR_W-1:0] count1_next;
  logic [POSITION_W-1:0] buffer_index;
  logic [CODE_WORD_CHIPS-1:0] buffer_word;

  assign taps = tap_table[code_index];
  assign mask = lfsr_mask(taps.length);
  assign top = lfsr_top(taps.length);
  assign init1 = lfsr1_init & mask;
  assign init2 = lfsr2_init & mask;
  assign count_plus_one = count1 + 1'b1;
  assign position_next = code_restart ? '0 : following;
  assign following_plus_one = {1'b0, position_next} + 1'b1;
  assign following_next = following_plus_one >= {1'b0, code_length} ? '0 : following_plus_one[CHIP_W-1:0];

  always_comb begin
    if (position_next == '0) begin
      reg1_next   = init1;
      reg2_next   = init2;
      count1_next = '0;
    end else begin
      reg2_next = lfsr_step(reg2, taps.taps2, mask, top);
      if (taps.reset_count != '0 && count_plus_one == taps.reset_count) begin
        reg1_next   = init1;
        count1_next = '0;
      end else begin
        reg1_next   = lfsr_step(reg1, taps.taps1, mask, top);
        count1_next = count_plus_one;
      end
    end
  end

  assign buffer_index = position_next[POSITION_W-1:0];
  assign buffer_word  = buffer[buffer_index[POSITION_W-1:BIT_W]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      following <= '0;
      reg1 <= '0;
      reg2 <= '0;
      count1 <= '0;
      code_chip <= 1'b0;
    end else if (code_restart || code_advance) begin
      following <= following_next;
      reg1 <= reg1_next;
      reg2 <= reg2_next;
      count1 <= count1_next;
      if (code_src == CODE_SRC_GOLD) begin
        code_chip <= reg1_next[0] ^ reg2_next[0];
      end else begin
        code_chip <= buffer_word[buffer_index[BIT_W-1:0]];
      end
    end
  end

`ifndef SYNTHESIS
  property p_copy_reads_in_order;
    @(posedge clk) disable iff (!rst_n) copy_live |-> stored < issued;
  endproperty
  a_copy_reads_in_order :
  assert property (p_copy_reads_in_order);

  property p_no_request_when_idle;
    @(posedge clk) disable iff (!rst_n) read_request |-> copy_busy;
  endproperty
  a_no_request_when_idle :
  assert property (p_no_request_when_idle);
`endif

endmodule
