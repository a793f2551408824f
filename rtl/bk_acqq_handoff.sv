// Handoff restart words: apply index and code rate in input samples
//
// The apply index is S0 + 10h + round(kP) with the smallest k that reaches F + 1024, where P is
// the code period in input samples with 12 fraction bits. With D the distance from S0 + 10h to
// F + 1024, that index is F + 1024 + floor((P - 1 - R) / 2^12) with R = (D x 2^12 - 2^11 - 1)
// mod P, so only a remainder is needed. A shift-and-subtract loop finds it one dividend bit per
// two cycles, and the code rate is divided by 5 alongside. Wide adds go in 24-bit halves to keep
// one add per cycle.
module bk_acqq_handoff
  import bk_pkg::*;
  import bk_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         start,
    input logic [   SAMPLE_INDEX_W-1:0] first_sample,
    input logic [                 15:0] hypothesis,
    input logic [                 15:0] period,
    input logic [PERIOD_FRACTION_W-1:0] period_excess,
    input logic [   SAMPLE_INDEX_W-1:0] finish,
    input logic [      CODE_RATE_W-1:0] code_rate,

    output logic                      done,
    output logic [SAMPLE_INDEX_W-1:0] apply_index,
    output logic [   CODE_RATE_W-1:0] lane_rate
);

  localparam int unsigned HALF_W = SAMPLE_INDEX_W / 2;
  localparam int unsigned FINE_W = 16 + PERIOD_FRACTION_W;
  localparam int unsigned STEP_W = FINE_W + 3;
  localparam int unsigned WHOLE_W = STEP_W - PERIOD_FRACTION_W;
  localparam int unsigned OFFSET_W = 20;
  localparam int unsigned DIVIDEND_W = SAMPLE_INDEX_W - 1 + PERIOD_FRACTION_W;
  localparam int unsigned DISTANCE_BITS = DIVIDEND_W;
  localparam int unsigned RATE_BITS = CODE_RATE_W + 1;
  localparam int unsigned LEFT_W = 6;
  localparam int unsigned TRIAL_LOW_W = 16;
  localparam int unsigned TRIAL_HIGH_W = STEP_W + 1 - TRIAL_LOW_W;
  localparam logic [HALF_W-1:0] LEAD = 24'd1024;
  localparam logic [3:0] FIVE = 4'd5;

  typedef enum logic [3:0] {
    HANDOFF_IDLE       = 4'd0,
    HANDOFF_LOW        = 4'd1,
    HANDOFF_HIGH       = 4'd2,
    HANDOFF_DIFF_LOW   = 4'd3,
    HANDOFF_DIFF_HIGH  = 4'd4,
    HANDOFF_MODULO     = 4'd5,
    HANDOFF_STEP       = 4'd6,
    HANDOFF_APPLY_LOW  = 4'd7,
    HANDOFF_APPLY_HIGH = 4'd8
  } handoff_e;

  handoff_e state;
  logic [15:0] period_whole;
  logic [PERIOD_FRACTION_W-1:0] excess;
  logic [FINE_W-1:0] fine_period;
  logic [STEP_W-1:0] samples_per_period;
  logic [OFFSET_W-1:0] offset;
  logic [HALF_W:0] base_low;
  logic [HALF_W:0] target_low;
  logic [SAMPLE_INDEX_W-1:0] base;
  logic [SAMPLE_INDEX_W-1:0] target;
  logic [HALF_W-1:0] base_high_carried;
  logic [HALF_W-1:0] target_high_carried;
  logic [HALF_W:0] distance_low;
  logic [DIVIDEND_W-1:0] distance_bits;
  logic behind;
  logic [STEP_W-1:0] remainder;
  logic [TRIAL_LOW_W:0] trial_low;
  logic distance_select;
  logic [LEFT_W-1:0] distance_left;
  logic [RATE_BITS-1:0] rate_dividend;
  logic [2:0] rate_remainder;
  logic [CODE_RATE_W-1:0] rate_quotient;
  logic [LEFT_W-1:0] rate_left;
  logic [WHOLE_W-1:0] step_up;
  logic step_low_carry;
  logic [WHOLE_W-1:0] step_high;
  logic [WHOLE_W-1:0] step_high_carried;
  logic [PERIOD_FRACTION_W:0] step_low_sum;
  logic [WHOLE_W-1:0] remainder_high_inverted;

  assign step_low_sum = {1'b0, samples_per_period[PERIOD_FRACTION_W-1:0]} +
      {1'b0, ~remainder[PERIOD_FRACTION_W-1:0]};
  assign remainder_high_inverted = ~remainder[STEP_W-1:PERIOD_FRACTION_W];
  logic [HALF_W:0] sum_low;
  logic [TRIAL_LOW_W:0] five_low;
  logic [STEP_W-TRIAL_LOW_W-1:0] five_high;
  logic [STEP_W-TRIAL_LOW_W-1:0] five_high_carried;

  // High half of D - 1, whose top bit says that F + 1024 is not ahead of S0 + 10h
  logic [HALF_W-1:0] distance_high;

  assign distance_high = target[SAMPLE_INDEX_W-1:HALF_W] - base[SAMPLE_INDEX_W-1:HALF_W] -
      HALF_W'(distance_low[HALF_W]);

  // Dividend bits most significant first, the rate's one per cycle and the distance's one per two
  logic [STEP_W:0] remainder_shifted;
  logic [3:0] rate_shifted;
  logic looping;
  logic [TRIAL_HIGH_W:0] trial_high;
  logic [STEP_W-1:0] trial;

  assign remainder_shifted = {remainder, distance_bits[DIVIDEND_W-1]};

  // High half of the trial, borrowing from the low half registered in the step's first cycle. Its
  // top bit is set when the shifted remainder is below the period.
  assign trial_high = {1'b0, remainder_shifted[STEP_W:TRIAL_LOW_W]} -
      {1'b0, samples_per_period[STEP_W-1:TRIAL_LOW_W]} - (TRIAL_HIGH_W + 1)'(trial_low[TRIAL_LOW_W]);
  assign trial = STEP_W'({trial_high[TRIAL_HIGH_W-1:0], trial_low[TRIAL_LOW_W-1:0]});
  assign rate_shifted = {rate_remainder, rate_dividend[RATE_BITS-1]};
  assign looping = distance_left != '0 || rate_left != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= HANDOFF_IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        HANDOFF_IDLE: begin
          if (start) begin
            state <= HANDOFF_LOW;
          end
        end
        HANDOFF_LOW: state <= HANDOFF_HIGH;
        HANDOFF_HIGH: state <= HANDOFF_DIFF_LOW;
        HANDOFF_DIFF_LOW: state <= HANDOFF_DIFF_HIGH;
        HANDOFF_DIFF_HIGH: state <= HANDOFF_MODULO;
        HANDOFF_MODULO: begin
          if (!looping) begin
            state <= HANDOFF_STEP;
          end
        end
        HANDOFF_STEP: state <= HANDOFF_APPLY_LOW;
        HANDOFF_APPLY_LOW: state <= HANDOFF_APPLY_HIGH;
        default: begin
          state <= HANDOFF_IDLE;
          done  <= 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      HANDOFF_IDLE: begin
        if (start) begin
          period_whole  <= period;
          excess        <= period_excess;
          offset        <= (OFFSET_W'(hypothesis) << 3) + (OFFSET_W'(hypothesis) << 1);
          base          <= first_sample;
          target        <= finish;
          rate_dividend <= RATE_BITS'(code_rate) + RATE_BITS'(2);
        end
      end

      // S0 + 10h and F + 1024, and the fine period
      HANDOFF_LOW: fine_period <= {period_whole, PERIOD_FRACTION_W'(0)} - FINE_W'(excess);
      HANDOFF_HIGH: begin
        base <= {
          base_low[HALF_W] ? base_high_carried : base[SAMPLE_INDEX_W-1:HALF_W], base_low[HALF_W-1:0]
        };
        target <= {
          target_low[HALF_W] ? target_high_carried : target[SAMPLE_INDEX_W-1:HALF_W],
          target_low[HALF_W-1:0]
        };
      end

      HANDOFF_DIFF_LOW: begin
        samples_per_period <= {
          five_low[TRIAL_LOW_W] ? five_high_carried : five_high, five_low[TRIAL_LOW_W-1:0]
        };
      end

      // D x 2^12 - 2^11 - 1 is D - 1 followed by a zero and eleven ones
      HANDOFF_DIFF_HIGH: begin
        distance_bits <= {
          distance_high[HALF_W-2:0],
          distance_low[HALF_W-1:0],
          1'b0,
          {(PERIOD_FRACTION_W - 1) {1'b1}}
        };
        behind <= distance_high[HALF_W-1];
        remainder <= '0;
        distance_select <= 1'b0;
        distance_left <= LEFT_W'(DISTANCE_BITS);
        rate_remainder <= '0;
        rate_left <= LEFT_W'(RATE_BITS);
      end

      HANDOFF_MODULO: begin
        if (distance_left != '0) begin
          distance_select <= !distance_select;
        end
        if (distance_left != '0 && distance_select) begin
          distance_left <= distance_left - 1'b1;
          distance_bits <= distance_bits << 1;
          remainder <= trial_high[TRIAL_HIGH_W] ? remainder_shifted[STEP_W-1:0] : trial;
        end
        if (rate_left != '0) begin
          rate_left <= rate_left - 1'b1;
          rate_dividend <= rate_dividend << 1;
          if (rate_shifted >= FIVE) begin
            rate_remainder <= 3'(rate_shifted - FIVE);
            rate_quotient  <= {rate_quotient[CODE_RATE_W-2:0], 1'b1};
          end else begin
            rate_remainder <= rate_shifted[2:0];
            rate_quotient  <= {rate_quotient[CODE_RATE_W-2:0], 1'b0};
          end
        end
      end

      // Whole samples of P - 1 - R, taken as P plus the inverted remainder
      HANDOFF_STEP: step_up <= step_low_carry ? step_high_carried : step_high;

      default: ;
    endcase
  end

  // A distance step takes two cycles. The first registers the low half of the trial subtraction
  // with its borrow, and the second forms the high half and picks the new remainder, because the
  // whole 33-bit subtraction in one cycle missed the clock.
  always_ff @(posedge clk) begin
    trial_low <= {1'b0, remainder_shifted[TRIAL_LOW_W-1:0]} -
        {1'b0, samples_per_period[TRIAL_LOW_W-1:0]};
  end

  // The half sums are registered in every cycle, and each is taken only in the state after the one
  // whose operands it needs. Formed under the state decode, they shared adders between states and
  // the decode missed the clock. A carry into a high half only selects its sum plus one.
  always_ff @(posedge clk) begin
    // S0 + 10h and F + 1024, taken in the high state
    base_low <= (HALF_W + 1)'(base[HALF_W-1:0]) + (HALF_W + 1)'(offset);
    target_low <= (HALF_W + 1)'(target[HALF_W-1:0]) + (HALF_W + 1)'(LEAD);
    base_high_carried <= base[SAMPLE_INDEX_W-1:HALF_W] + 1'b1;
    target_high_carried <= target[SAMPLE_INDEX_W-1:HALF_W] + 1'b1;

    // D - 1, where a borrow shows as the top bit of the low half
    distance_low <= (HALF_W + 1)'(target[HALF_W-1:0]) - (HALF_W + 1)'(base[HALF_W-1:0]) -
        (HALF_W + 1)'(1);

    sum_low <= (HALF_W + 1)'(target[HALF_W-1:0]) + (HALF_W + 1)'(step_up);

    // Whole samples of P - 1 - R, taken in the step state. The remainder is final in the last
    // modulo cycle, in which the loop only sees that it has ended.
    step_low_carry <= step_low_sum[PERIOD_FRACTION_W];
    step_high <= samples_per_period[STEP_W-1:PERIOD_FRACTION_W] + remainder_high_inverted;
    step_high_carried <= samples_per_period[STEP_W-1:PERIOD_FRACTION_W] + remainder_high_inverted +
        1'b1;

    // Five periods, taken in the difference state
    five_low <= (TRIAL_LOW_W + 1)'({fine_period[TRIAL_LOW_W-3:0], 2'b0}) +
        (TRIAL_LOW_W + 1)'(fine_period[TRIAL_LOW_W-1:0]);
    five_high <= (STEP_W - TRIAL_LOW_W)'(fine_period[FINE_W-1:TRIAL_LOW_W-2]) +
        (STEP_W - TRIAL_LOW_W)'(fine_period[FINE_W-1:TRIAL_LOW_W]);
    five_high_carried <= (STEP_W - TRIAL_LOW_W)'(fine_period[FINE_W-1:TRIAL_LOW_W-2]) +
        (STEP_W - TRIAL_LOW_W)'(fine_period[FINE_W-1:TRIAL_LOW_W]) + 1'b1;
  end

  // F + 1024 + floor((P - 1 - R) / 2^12), or S0 + 10h itself when F + 1024 is not ahead of it
  always_ff @(posedge clk) begin
    if (state == HANDOFF_APPLY_HIGH) begin
      apply_index <= behind ? base : {
        sum_low[HALF_W] ? target_high_carried : target[SAMPLE_INDEX_W-1:HALF_W],
        sum_low[HALF_W-1:0]
      };
    end
  end

  assign lane_rate = rate_quotient;

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge clk) disable iff (!rst_n) start |-> state == HANDOFF_IDLE;
  endproperty
  a_start_idle :
  assert property (p_start_idle);

  property p_period_positive;
    @(posedge clk) disable iff (!rst_n) start |-> period != '0;
  endproperty
  a_period_positive :
  assert property (p_period_positive);

  // The split sums give the whole ones
  property p_five_periods;
    @(posedge clk) disable iff (!rst_n) state == HANDOFF_DIFF_HIGH |->
        samples_per_period == (STEP_W'(fine_period) << 2) + STEP_W'(fine_period);
  endproperty
  a_five_periods :
  assert property (p_five_periods);

  property p_step_up;
    @(posedge clk) disable iff (!rst_n) state == HANDOFF_APPLY_LOW |->
        step_up == WHOLE_W'((samples_per_period + ~remainder) >> PERIOD_FRACTION_W);
  endproperty
  a_step_up :
  assert property (p_step_up);

  property p_remainder_below_period;
    @(posedge clk) disable iff (!rst_n) state == HANDOFF_STEP |-> remainder < samples_per_period;
  endproperty
  a_remainder_below_period :
  assert property (p_remainder_below_period);
`endif

endmodule
