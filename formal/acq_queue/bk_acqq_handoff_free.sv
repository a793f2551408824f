// Stand-in for bk_acqq_handoff in the job queue proof: done any number of cycles after start
//
// The proof script cuts finish_now and the two free words into values the solver chooses in every
// cycle, so a handoff takes from one cycle to any number, and its words are any values. This covers
// the real unit's 127 cycles and every other latency, while the queue's own logic stays as built.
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

  logic finish_now;
  logic [SAMPLE_INDEX_W-1:0] free_apply_index;
  logic [CODE_RATE_W-1:0] free_lane_rate;
  logic busy;

  assign finish_now = 1'b0;
  assign free_apply_index = '0;
  assign free_lane_rate = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy <= 1'b1;
      end else if (busy && finish_now) begin
        busy <= 1'b0;
        done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (busy && finish_now && !start) begin
      apply_index <= free_apply_index;
      lane_rate   <= free_lane_rate;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{first_sample, hypothesis, period, period_excess, finish, code_rate};

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !start || !busy);

endmodule
