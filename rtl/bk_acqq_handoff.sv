// Handoff restart words: apply index and code rate in input samples
//
// The apply index is S0 + 10h + kP with the smallest k that reaches F + 1024. With D the distance
// from S0 + 10h to F + 1024, that index is F + 1024 + P - 1 - ((D - 1) mod P), so only a
// remainder is needed; a shift-and-subtract loop finds it one bit of D per cycle. The code rate is
// divided by 5 in the same loop. Wide adds go in 24-bit halves to keep one add per cycle.
module bk_acqq_handoff
  import bk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      start,
    input logic [SAMPLE_INDEX_W-1:0] first_sample,
    input logic [              15:0] hypothesis,
    input logic [              15:0] period,
    input logic [SAMPLE_INDEX_W-1:0] finish,
    input logic [   CODE_RATE_W-1:0] code_rate,

    output logic                      done,
    output logic [SAMPLE_INDEX_W-1:0] apply_index,
    output logic [   CODE_RATE_W-1:0] lane_rate
);

  localparam int unsigned HALF_W = SAMPLE_INDEX_W / 2;
  localparam int unsigned STEP_W = 20;
  localparam int unsigned DISTANCE_BITS = SAMPLE_INDEX_W - 1;
  localparam int unsigned RATE_BITS = CODE_RATE_W + 1;
  localparam int unsigned LEFT_W = 6;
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
  logic [STEP_W-1:0] samples_per_period;
  logic [STEP_W-1:0] offset;
  logic [HALF_W:0] base_low;
  logic [HALF_W:0] target_low;
  logic [SAMPLE_INDEX_W-1:0] base;
  logic [SAMPLE_INDEX_W-1:0] target;
  logic [HALF_W:0] distance_low;
  logic [SAMPLE_INDEX_W-1:0] distance_bits;
  logic behind;
  logic [STEP_W-1:0] remainder;
  logic [LEFT_W-1:0] distance_left;
  logic [RATE_BITS-1:0] rate_dividend;
  logic [2:0] rate_remainder;
  logic [CODE_RATE_W-1:0] rate_quotient;
  logic [LEFT_W-1:0] rate_left;
  logic [STEP_W-1:0] step_up;
  logic [HALF_W:0] sum_low;

  // High half of D - 1, whose top bit says that F + 1024 is not ahead of S0 + 10h
  logic [HALF_W-1:0] distance_high;

  assign distance_high = target[SAMPLE_INDEX_W-1:HALF_W] - base[SAMPLE_INDEX_W-1:HALF_W] -
      HALF_W'(distance_low[HALF_W]);

  // One bit of each dividend per cycle, most significant first
  logic [STEP_W-1:0] remainder_shifted;
  logic [3:0] rate_shifted;
  logic looping;

  assign remainder_shifted = {remainder[STEP_W-2:0], distance_bits[SAMPLE_INDEX_W-2]};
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
          samples_per_period <= (STEP_W'(period) << 2) + STEP_W'(period);
          offset             <= (STEP_W'(hypothesis) << 3) + (STEP_W'(hypothesis) << 1);
          base               <= first_sample;
          target             <= finish;
          rate_dividend      <= RATE_BITS'(code_rate) + RATE_BITS'(2);
        end
      end

      // S0 + 10h and F + 1024
      HANDOFF_LOW: begin
        base_low   <= (HALF_W + 1)'(base[HALF_W-1:0]) + (HALF_W + 1)'(offset);
        target_low <= (HALF_W + 1)'(target[HALF_W-1:0]) + (HALF_W + 1)'(LEAD);
      end
      HANDOFF_HIGH: begin
        base <= {base[SAMPLE_INDEX_W-1:HALF_W] + HALF_W'(base_low[HALF_W]), base_low[HALF_W-1:0]};
        target <= {
          target[SAMPLE_INDEX_W-1:HALF_W] + HALF_W'(target_low[HALF_W]), target_low[HALF_W-1:0]
        };
      end

      // D - 1, where a borrow shows as the top bit of the low half
      HANDOFF_DIFF_LOW: begin
        distance_low <= (HALF_W + 1)'(target[HALF_W-1:0]) - (HALF_W + 1)'(base[HALF_W-1:0]) -
            (HALF_W + 1)'(1);
      end
      HANDOFF_DIFF_HIGH: begin
        distance_bits <= {distance_high, distance_low[HALF_W-1:0]};
        behind <= distance_high[HALF_W-1];
        remainder <= '0;
        distance_left <= LEFT_W'(DISTANCE_BITS);
        rate_remainder <= '0;
        rate_left <= LEFT_W'(RATE_BITS);
      end

      HANDOFF_MODULO: begin
        if (distance_left != '0) begin
          distance_left <= distance_left - 1'b1;
          distance_bits <= distance_bits << 1;
          remainder <= remainder_shifted >= samples_per_period ?
              remainder_shifted - samples_per_period : remainder_shifted;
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

      HANDOFF_STEP: step_up <= samples_per_period - STEP_W'(1) - remainder;

      HANDOFF_APPLY_LOW: sum_low <= (HALF_W + 1)'(target[HALF_W-1:0]) + (HALF_W + 1)'(step_up);

      default: ;
    endcase
  end

  // F + 1024 + P - 1 - remainder, or S0 + 10h itself when F + 1024 is not ahead of it
  always_ff @(posedge clk) begin
    if (state == HANDOFF_APPLY_HIGH) begin
      apply_index <= behind ? base :
          {target[SAMPLE_INDEX_W-1:HALF_W] + HALF_W'(sum_low[HALF_W]), sum_low[HALF_W-1:0]};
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

  property p_remainder_below_period;
    @(posedge clk) disable iff (!rst_n) state == HANDOFF_STEP |-> remainder < samples_per_period;
  endproperty
  a_remainder_below_period :
  assert property (p_remainder_below_period);
`endif

endmodule
