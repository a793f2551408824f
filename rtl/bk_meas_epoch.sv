// Epoch timing, snapshot arm, taken or skipped epochs and the start of record building
//
// The arm is decided in the last cycle of every frame and holds for the whole next frame, so the
// lanes see one arm value in all their read cycles. When the epoch frame starts we take the epoch if
// the arm is up and skip it otherwise, then step the next epoch by the period and commit the new value
// only in the frame's last cycle, after every lane has compared the old one. 48-bit sums are split
// into two 24-bit halves over two cycles.
module bk_meas_epoch
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT
) (
    input logic clk,
    input logic rst_n,

    input logic                      frame_start,
    input logic [ FRAME_CYCLE_W-1:0] frame_cycle,
    input logic [SAMPLE_INDEX_W-1:0] sample_index,

    input logic [SAMPLE_INDEX_W-1:0] epoch_next,
    input logic [              31:0] epoch_period,
    input logic                      epoch_enable,

    input logic pending,

    output logic                      epoch_arm,
    output logic [SAMPLE_INDEX_W-1:0] epoch_index,
    output logic                      taken,
    output logic                      skipped,
    output logic [SAMPLE_INDEX_W-1:0] epoch_sample,
    output logic [SAMPLE_INDEX_W-1:0] epoch_last,
    output logic                      build_start
);

  localparam int unsigned HALF_W = SAMPLE_INDEX_W / 2;
  localparam logic [HALF_W-1:0] BUILD_DELAY = HALF_W'(UPDATE_DELAY);
  localparam logic [FRAME_CYCLE_W-1:0] LAST_CYCLE = FRAME_CYCLE_W'(CFG.frame_cycles - 1);

  typedef enum logic [2:0] {
    EPOCH_IDLE,
    EPOCH_SEEK_DIFF,
    EPOCH_SEEK_HIGH,
    EPOCH_SEEK_TEST,
    EPOCH_SEEK_STEP,
    EPOCH_WAIT
  } epoch_state_e;

  epoch_state_e state;
  logic enable_q;
  logic frame_end;
  logic epoch_hit;

  logic [HALF_W:0] diff_low;
  logic [HALF_W-1:0] index_high;
  logic [HALF_W-1:0] diff_high;
  logic low_beyond_one;
  logic ahead;

  logic [HALF_W:0] sum_low;
  logic [HALF_W-1:0] step_high;
  logic [HALF_W-1:0] step_carried;
  logic [HALF_W:0] build_low;
  logic step_stage;
  logic step_pending;
  logic [SAMPLE_INDEX_W-1:0] next_stepped;
  logic [SAMPLE_INDEX_W-1:0] stepped_index;
  logic [SAMPLE_INDEX_W-1:0] build_index;
  logic build_armed;

  // {carry, sum} of two HALF_W-bit words with the carries from a parallel prefix (Kogge-Stone).
  // Synthesis builds these sums as ripple adders, which came close to the clock.
  function automatic logic [HALF_W:0] prefix_add(input logic [HALF_W-1:0] a,
                                                 input logic [HALF_W-1:0] b, input logic carry_in);
    logic [HALF_W-1:0] generate_bits;
    logic [HALF_W-1:0] propagate_bits;
    generate_bits = a & b;
    propagate_bits = a ^ b;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    // Downward within a level, so each node reads its partner from the level before
    for (int unsigned distance = 1; distance < HALF_W; distance = distance * 2) begin
      for (int unsigned k = HALF_W - 1; k >= distance; k--) begin
        generate_bits[k]  = generate_bits[k] | (propagate_bits[k] & generate_bits[k-distance]);
        propagate_bits[k] = propagate_bits[k] & propagate_bits[k-distance];
      end
    end
    return {generate_bits[HALF_W-1], a ^ b ^ {generate_bits[HALF_W-2:0], carry_in}};
  endfunction

  assign frame_end = frame_cycle == LAST_CYCLE;

  // Sums of the seek and step states. The top bit of diff_low is the borrow of the low half, as
  // in a plain subtraction.
  logic [  HALF_W:0] low_difference;
  logic [  HALF_W:0] difference_low;
  logic [HALF_W-1:0] high_difference;
  logic [  HALF_W:0] period_sum_low;
  logic [HALF_W-1:0] period_sum_high;
  logic [HALF_W-1:0] period_carried_high;

  assign low_difference = prefix_add(epoch_index[HALF_W-1:0], ~sample_index[HALF_W-1:0], 1'b1);
  assign difference_low = {!low_difference[HALF_W], low_difference[HALF_W-1:0]};
  assign high_difference = HALF_W'(prefix_add(
      epoch_index[SAMPLE_INDEX_W-1:HALF_W], ~index_high, !diff_low[HALF_W]
  ));
  assign period_sum_low = prefix_add(epoch_index[HALF_W-1:0], epoch_period[HALF_W-1:0], 1'b0);
  assign period_sum_high = HALF_W'(prefix_add(
      epoch_index[SAMPLE_INDEX_W-1:HALF_W], HALF_W'(epoch_period[31:HALF_W]), 1'b0
  ));
  assign period_carried_high = HALF_W'(prefix_add(
      epoch_index[SAMPLE_INDEX_W-1:HALF_W], HALF_W'(epoch_period[31:HALF_W]), 1'b1
  ));

  assign epoch_hit = frame_start && state == EPOCH_WAIT && sample_index == epoch_index;

  // The high half of the step is summed with and without the low half's carry beside the low
  // half, so the carry only selects. Summed in the next cycle, it shared one adder with the distance's high half behind
  // the state decode, and that missed the clock.
  assign stepped_index = {sum_low[HALF_W] ? step_carried : step_high, sum_low[HALF_W-1:0]};

  // An epoch within two samples of the index counts as passed
  assign ahead = !diff_high[HALF_W-1] && (diff_high != '0 || low_beyond_one);

  // Epoch state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= EPOCH_IDLE;
      enable_q       <= 1'b0;
      epoch_index    <= '0;
      epoch_arm      <= 1'b0;
      diff_low       <= '0;
      index_high     <= '0;
      diff_high      <= '0;
      low_beyond_one <= 1'b0;
      sum_low        <= '0;
      step_high      <= '0;
      step_carried   <= '0;
      step_stage     <= 1'b0;
      step_pending   <= 1'b0;
      next_stepped   <= '0;
    end else begin
      enable_q <= epoch_enable;

      if (frame_end) begin
        epoch_arm <= state == EPOCH_WAIT && !pending;
      end

      if (!epoch_enable) begin
        state        <= EPOCH_IDLE;
        step_stage   <= 1'b0;
        step_pending <= 1'b0;
      end else if (!enable_q) begin
        state       <= EPOCH_SEEK_DIFF;
        epoch_index <= epoch_next;
      end else begin
        case (state)
          EPOCH_SEEK_DIFF: begin
            diff_low <= difference_low;
            index_high <= sample_index[SAMPLE_INDEX_W-1:HALF_W];
            state <= EPOCH_SEEK_HIGH;
          end
          EPOCH_SEEK_HIGH: begin
            diff_high <= high_difference;
            low_beyond_one <= diff_low[HALF_W-1:1] != '0;
            sum_low <= period_sum_low;
            step_high <= period_sum_high;
            step_carried <= period_carried_high;
            state <= EPOCH_SEEK_TEST;
          end
          // The step is picked in the test cycle, so that the epoch index only ever loads a
          // register
          EPOCH_SEEK_TEST: begin
            next_stepped <= stepped_index;
            state <= ahead ? EPOCH_WAIT : EPOCH_SEEK_STEP;
          end
          EPOCH_SEEK_STEP: begin
            epoch_index <= next_stepped;
            state <= EPOCH_SEEK_DIFF;
          end
          EPOCH_WAIT: begin
            if (epoch_hit) begin
              sum_low <= period_sum_low;
              step_high <= period_sum_high;
              step_carried <= period_carried_high;
              step_stage <= 1'b1;
            end
            if (step_stage) begin
              next_stepped <= stepped_index;
              step_stage   <= 1'b0;
              step_pending <= 1'b1;
            end

            // The lanes compare the old epoch until the frame ends
            if (frame_end && step_pending) begin
              epoch_index  <= next_stepped;
              step_pending <= 1'b0;
            end
          end
          default: state <= EPOCH_IDLE;
        endcase
      end
    end
  end

  // Taken or skipped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken        <= 1'b0;
      skipped      <= 1'b0;
      epoch_sample <= '0;
      epoch_last   <= '0;
      build_low    <= '0;
    end else begin
      taken   <= epoch_hit && epoch_arm;
      skipped <= epoch_hit && !epoch_arm;
      if (epoch_hit) begin
        epoch_sample <= epoch_index;
        build_low    <= {1'b0, epoch_index[HALF_W-1:0]} + {1'b0, BUILD_DELAY};
        if (epoch_arm) begin
          epoch_last <= epoch_index;
        end
      end
    end
  end

  // Records are built once the index has passed the epoch by the update delay
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_index <= '0;
      build_armed <= 1'b0;
      build_start <= 1'b0;
    end else begin
      build_start <= 1'b0;
      if (taken) begin
        build_index <= {
          epoch_last[SAMPLE_INDEX_W-1:HALF_W] + HALF_W'(build_low[HALF_W]), build_low[HALF_W-1:0]
        };
        build_armed <= 1'b1;
      end else if (build_armed && frame_start && sample_index == build_index) begin
        build_armed <= 1'b0;
        build_start <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  property p_arm_stable_in_frame;
    @(posedge clk) disable iff (!rst_n) !frame_start |-> $stable(
        epoch_arm
    );
  endproperty
  a_arm_stable_in_frame :
  assert property (p_arm_stable_in_frame);

  property p_not_taken_and_skipped;
    @(posedge clk) disable iff (!rst_n) !(taken && skipped);
  endproperty
  a_not_taken_and_skipped :
  assert property (p_not_taken_and_skipped);

  property p_no_epoch_while_pending;
    @(posedge clk) disable iff (!rst_n) taken |-> !pending;
  endproperty
  a_no_epoch_while_pending :
  assert property (p_no_epoch_while_pending);

  property p_step_before_frame_end;
    @(posedge clk) disable iff (!rst_n) frame_end |-> !step_stage;
  endproperty
  a_step_before_frame_end :
  assert property (p_step_before_frame_end);
`endif

endmodule
