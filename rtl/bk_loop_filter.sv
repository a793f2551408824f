// Loop filter sums of the carrier, code and relative loops
//
// Gain terms arrive from the shared multiplier tagged with their coefficient word and wait here
// until their sum starts. A job starts three chains: rate, frequency and carrier word for the
// carrier loop, integrator and rate for the code loop, and integrator and word for the relative
// loop. Each link of a chain starts when the one before it is done, and every sum is exact before
// its clamp. Terms of the 16-bit errors are held at 56 bits, and the code integrator sums at 72
// bits because the aiding term can reach 2^70.
module bk_loop_filter
  import bk_pkg::*;
#(
    localparam int unsigned TERM_W = 72
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     term_valid,
    input  logic        [       3:0] term_word,
    input  logic signed [TERM_W-1:0] term_value,
    input  logic                     term_round,
    input  logic                     acc_start,
    input  logic                     code_start,
    input  logic                     rel_start,
    input  logic signed [      47:0] old_acc,
    input  logic signed [      63:0] old_vel,
    input  logic        [      63:0] old_code,
    input  logic signed [      63:0] old_rel,
    input  logic signed [      31:0] old_carr_freq,
    output logic                     acc_done,
    output logic                     vel_done,
    output logic                     carr_done,
    output logic                     delta_done,
    output logic                     code_done,
    output logic                     rate_done,
    output logic                     rel_done,
    output logic                     rel_out_done,
    output logic signed [      47:0] acc_next,
    output logic signed [      63:0] vel_next,
    output logic signed [      31:0] carr_next,
    output logic signed [      31:0] carr_delta,
    output logic        [      63:0] code_next,
    output logic        [      31:0] rate_next,
    output logic signed [      63:0] rel_next,
    output logic signed [      31:0] rel_freq_next
);

  localparam int unsigned SUM_W = 68;
  localparam int unsigned CODE_SUM_W = 72;
  localparam int unsigned HELD_W = 56;
  localparam int unsigned NUM_WORDS = 10;

  // Coefficient words, as numbered in the set
  localparam int unsigned WORD_PLL_K1 = 0;
  localparam int unsigned WORD_PLL_K2 = 1;
  localparam int unsigned WORD_PLL_K3 = 2;
  localparam int unsigned WORD_FLL_K1 = 3;
  localparam int unsigned WORD_FLL_K2 = 4;
  localparam int unsigned WORD_DLL_K1 = 5;
  localparam int unsigned WORD_DLL_K2 = 6;
  localparam int unsigned WORD_REL_K1 = 8;
  localparam int unsigned WORD_REL_K2 = 9;

  localparam int unsigned CODE_RATE_MAX = 32'hC000_0000;

  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< 31;
  localparam logic signed [SUM_W-1:0] ACC_MAX = (SUM_W'(1) <<< 47) - SUM_W'(1);
  localparam logic signed [SUM_W-1:0] ACC_MIN = -(SUM_W'(1) <<< 47);
  localparam logic signed [SUM_W-1:0] WIDE_MAX = (SUM_W'(1) <<< 63) - SUM_W'(1);
  localparam logic signed [SUM_W-1:0] WIDE_MIN = -(SUM_W'(1) <<< 63);
  localparam logic signed [SUM_W-1:0] WORD_MAX = (SUM_W'(1) <<< 31) - SUM_W'(1);
  localparam logic signed [SUM_W-1:0] WORD_MIN = -(SUM_W'(1) <<< 31);
  localparam logic signed [CODE_SUM_W-1:0] CODE_MAX = CODE_SUM_W'(CODE_RATE_MAX) <<< 32;
  localparam logic signed [SUM_W-1:0] RATE_MAX = SUM_W'(CODE_RATE_MAX);

  // Terms, with their rounding bits
  logic signed [HELD_W-1:0] term      [NUM_WORDS];
  logic                     term_carry[NUM_WORDS];

  always_ff @(posedge clk) begin
    if (term_valid) begin
      term[term_word]       <= HELD_W'(term_value);
      term_carry[term_word] <= term_round;
    end
  end

  // Carrier loop
  bk_loop_sum #(
      .SUM_W    (SUM_W),
      .OUT_W    (48),
      .SHIFT    (0),
      .MIN_VALUE(ACC_MIN),
      .MAX_VALUE(ACC_MAX)
  ) u_acc_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (acc_start),
      .in_a     (SUM_W'(old_acc)),
      .in_b     (SUM_W'(term[WORD_PLL_K3])),
      .in_c     (SUM_W'(term[WORD_FLL_K2])),
      .in_d     ('0),
      .in_carry ({term_carry[WORD_PLL_K3], term_carry[WORD_FLL_K2]}),
      .out_valid(acc_done),
      .out_value(acc_next)
  );

  bk_loop_sum #(
      .SUM_W    (SUM_W),
      .OUT_W    (64),
      .SHIFT    (0),
      .MIN_VALUE(WIDE_MIN),
      .MAX_VALUE(WIDE_MAX)
  ) u_vel_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (acc_done),
      .in_a     (SUM_W'(old_vel)),
      .in_b     (SUM_W'(term[WORD_PLL_K2])),
      .in_c     (SUM_W'(term[WORD_FLL_K1])),
      .in_d     (SUM_W'(acc_next)),
      .in_carry ({term_carry[WORD_PLL_K2], term_carry[WORD_FLL_K1]}),
      .out_valid(vel_done),
      .out_value(vel_next)
  );

  bk_loop_sum #(
      .SUM_W    (SUM_W),
      .OUT_W    (32),
      .SHIFT    (32),
      .MIN_VALUE(WORD_MIN),
      .MAX_VALUE(WORD_MAX)
  ) u_carr_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vel_done),
      .in_a     (SUM_W'(vel_next)),
      .in_b     (SUM_W'(term[WORD_PLL_K1])),
      .in_c     (ROUND_HALF),
      .in_d     ('0),
      .in_carry ({1'b0, term_carry[WORD_PLL_K1]}),
      .out_valid(carr_done),
      .out_value(carr_next)
  );

  // Carrier change for the aiding, in two halves, then clamped to a word
  logic        [16:0] change_low;
  logic        [15:0] high_new;
  logic        [15:0] high_old;
  logic signed [32:0] carr_change;
  logic               low_valid;
  logic               change_valid;

  always_ff @(posedge clk) begin
    if (carr_done) begin
      change_low <= {1'b0, carr_next[15:0]} + {1'b0, ~old_carr_freq[15:0]} + 17'd1;
      high_new   <= carr_next[31:16];
      high_old   <= old_carr_freq[31:16];
    end
  end

  always_ff @(posedge clk) begin
    if (low_valid) begin
      carr_change <= {
        {high_new[15], high_new} - {high_old[15], high_old} - 17'(!change_low[16]), change_low[15:0]
      };
    end
  end

  // The change leaves the word range exactly when its top two bits differ
  always_ff @(posedge clk) begin
    if (change_valid) begin
      if (carr_change[32] != carr_change[31]) begin
        carr_delta <= carr_change[32] ? 32'sh8000_0000 : 32'sh7FFF_FFFF;
      end else begin
        carr_delta <= carr_change[31:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_valid    <= 1'b0;
      change_valid <= 1'b0;
      delta_done   <= 1'b0;
    end else begin
      low_valid    <= carr_done;
      change_valid <= low_valid;
      delta_done   <= change_valid;
    end
  end

  // Code loop. The aiding term is the last to arrive and goes in straight from the multiplier.
  logic signed [63:0] code_sum;
  logic signed [31:0] rate_sum;

  assign code_next = code_sum;
  assign rate_next = rate_sum;

  bk_loop_sum #(
      .SUM_W    (CODE_SUM_W),
      .OUT_W    (64),
      .SHIFT    (0),
      .MIN_VALUE('0),
      .MAX_VALUE(CODE_MAX)
  ) u_code_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (code_start),
      .in_a     (CODE_SUM_W'(old_code)),
      .in_b     (CODE_SUM_W'(term[WORD_DLL_K2])),
      .in_c     (CODE_SUM_W'(term_value)),
      .in_d     ('0),
      .in_carry ({term_round, term_carry[WORD_DLL_K2]}),
      .out_valid(code_done),
      .out_value(code_sum)
  );

  bk_loop_sum #(
      .SUM_W    (SUM_W),
      .OUT_W    (32),
      .SHIFT    (32),
      .MIN_VALUE('0),
      .MAX_VALUE(RATE_MAX)
  ) u_rate_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (code_done),
      .in_a     (SUM_W'(code_next)),
      .in_b     (SUM_W'(term[WORD_DLL_K1])),
      .in_c     (ROUND_HALF),
      .in_d     ('0),
      .in_carry ({1'b0, term_carry[WORD_DLL_K1]}),
      .out_valid(rate_done),
      .out_value(rate_sum)
  );

  // Relative loop
  bk_loop_sum #(
      .SUM_W    (SUM_W),
      .OUT_W    (64),
      .SHIFT    (0),
      .MIN_VALUE(WIDE_MIN),
      .MAX_VALUE(WIDE_MAX)
  ) u_rel_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_start),
      .in_a     (SUM_W'(old_rel)),
      .in_b     (SUM_W'(term[WORD_REL_K2])),
      .in_c     ('0),
      .in_d     ('0),
      .in_carry ({1'b0, term_carry[WORD_REL_K2]}),
      .out_valid(rel_done),
      .out_value(rel_next)
  );

  bk_loop_sum #(
      .SUM_W    (SUM_W),
      .OUT_W    (32),
      .SHIFT    (32),
      .MIN_VALUE(WORD_MIN),
      .MAX_VALUE(WORD_MAX)
  ) u_rel_out_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_done),
      .in_a     (SUM_W'(rel_next)),
      .in_b     (SUM_W'(term[WORD_REL_K1])),
      .in_c     (ROUND_HALF),
      .in_d     ('0),
      .in_carry ({1'b0, term_carry[WORD_REL_K1]}),
      .out_valid(rel_out_done),
      .out_value(rel_freq_next)
  );

`ifndef SYNTHESIS
  property p_term_word;
    @(posedge clk) disable iff (!rst_n) term_valid |-> 32'(term_word) < NUM_WORDS;
  endproperty
  a_term_word :
  assert property (p_term_word);

  // The aiding term must arrive in the cycle its sum starts
  property p_aid_with_code;
    @(posedge clk) disable iff (!rst_n) code_start |-> term_valid && term_word == 4'd7;
  endproperty
  a_aid_with_code :
  assert property (p_aid_with_code);

  property p_chains_apart;
    @(posedge clk) disable iff (!rst_n)
      !(acc_start && acc_done) && !(rel_start && rel_done) && !(code_start && code_done);
  endproperty
  a_chains_apart :
  assert property (p_chains_apart);

  // A term of a 16-bit error is at most 2^54, so it is held without loss
  localparam logic signed [TERM_W-1:0] HELD_LIMIT = TERM_W'(1) <<< (HELD_W - 2);

  property p_held_term_range;
    @(posedge clk) disable iff (!rst_n)
      term_valid && term_word != 4'd7 |-> term_value <= HELD_LIMIT && term_value >= -HELD_LIMIT;
  endproperty
  a_held_term_range :
  assert property (p_held_term_range);
`endif

endmodule
