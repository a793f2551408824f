// DC removal for one component of one stream
//
// We keep a running mean times 2^16 in a 24-bit accumulator and subtract its rounded integer part
// from each sample, saturating back to 4 bits into the output register. A shift of zero passes the
// sample through. Samples arrive once per frame, so the accumulator update is spread over three
// registered stages after the load and is complete long before the next sample.
module bk_fe_dc
  import bk_pkg::*;
#(
    parameter int unsigned SHIFT_W = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     load,
    input  logic                     blank,
    input  bk_sample_t               sample,
    input  logic       [SHIFT_W-1:0] shift,
    input  logic                     lane_enable,
    output bk_sample_t               corrected,
    output bk_sample_t               lane_corrected
);

  localparam int unsigned DC_ACC_W = 24;
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned DIFF_W = 26;
  localparam int unsigned MEAN_W = DC_ACC_W - FRAC_W + 1;
  localparam logic signed [MEAN_W-1:0] SAMPLE_MAX = MEAN_W'(2 ** (SAMPLE_W - 1) - 1);
  localparam logic signed [MEAN_W-1:0] SAMPLE_MIN = -MEAN_W'(2 ** (SAMPLE_W - 1));

  logic signed [DC_ACC_W-1:0] acc;
  logic signed [MEAN_W-1:0] mean;
  logic signed [MEAN_W-1:0] error;
  logic signed [DIFF_W-1:0] diff_q;
  logic [SHIFT_W-1:0] shift_q;
  logic signed [DC_ACC_W-1:0] step_q;
  logic diff_valid_q;

  // Rounded mean and corrected sample
  assign mean  = MEAN_W'(acc >>> FRAC_W) + MEAN_W'({1'b0, acc[FRAC_W-1]});
  assign error = MEAN_W'(sample) - mean;

  bk_sample_t corrected_next;

  always_comb begin
    if (blank) begin
      corrected_next = '0;
    end else if (shift == '0) begin
      corrected_next = sample;
    end else if (error > SAMPLE_MAX) begin
      corrected_next = SAMPLE_W'(SAMPLE_MAX);
    end else if (error < SAMPLE_MIN) begin
      corrected_next = SAMPLE_W'(SAMPLE_MIN);
    end else begin
      corrected_next = SAMPLE_W'(error);
    end
  end

  // The lanes' copy is zero while they are disabled, applied as it loads so that it leaves a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected      <= '0;
      lane_corrected <= '0;
    end else if (load) begin
      corrected      <= corrected_next;
      lane_corrected <= lane_enable ? corrected_next : '0;
    end
  end

  // Accumulator update
  // The step is zero outside an update, so the accumulator adds it every cycle and its adder has no
  // enable in the path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_valid_q <= 1'b0;
      diff_q       <= '0;
      shift_q      <= '0;
      step_q       <= '0;
      acc          <= '0;
    end else begin
      diff_valid_q <= load && !blank;
      if (load) begin
        diff_q  <= (DIFF_W'(sample) <<< FRAC_W) - DIFF_W'(acc);
        shift_q <= shift;
      end
      step_q <= diff_valid_q ? DC_ACC_W'(diff_q >>> shift_q) : '0;
      acc    <= acc + step_q;
    end
  end

`ifndef SYNTHESIS
  localparam logic signed [DC_ACC_W-1:0] ACC_MAX = DC_ACC_W'(SAMPLE_MAX) <<< FRAC_W;
  localparam logic signed [DC_ACC_W-1:0] ACC_MIN = DC_ACC_W'(SAMPLE_MIN) <<< FRAC_W;

  property p_acc_bounded;
    @(posedge clk) disable iff (!rst_n) acc >= ACC_MIN && acc <= ACC_MAX;
  endproperty
  a_acc_bounded :
  assert property (p_acc_bounded);

  property p_output_holds;
    @(posedge clk) disable iff (!rst_n) !load |=> $stable(
        corrected
    );
  endproperty
  a_output_holds :
  assert property (p_output_holds);

  property p_acc_holds;
    @(posedge clk) disable iff (!rst_n) !diff_valid_q |-> ##2 $stable(
        acc
    );
  endproperty
  a_acc_holds :
  assert property (p_acc_holds);

  property p_blank_gives_zero;
    @(posedge clk) disable iff (!rst_n) load && blank |=> corrected == '0;
  endproperty
  a_blank_gives_zero :
  assert property (p_blank_gives_zero);

  property p_lane_copy;
    @(posedge clk) disable iff (!rst_n) load |=> lane_corrected == ($past(
        lane_enable
    ) ? corrected : '0);
  endproperty
  a_lane_copy :
  assert property (p_lane_copy);

  property p_bypass;
    @(posedge clk) disable iff (!rst_n) load && !blank && shift == '0 |=> corrected == $past(
        sample
    );
  endproperty
  a_bypass :
  assert property (p_bypass);

  property p_update_done_before_next;
    @(posedge clk) disable iff (!rst_n) load |-> !diff_valid_q && !$past(
        diff_valid_q
    );
  endproperty
  a_update_done_before_next :
  assert property (p_update_done_before_next);
`endif

endmodule
