// Effective job settings and the lengths derived from them
//
// Software jobs only have their zero and out-of-range fields replaced. A reacquisition job is put
// together from the request, the slot's kept config and the reacquisition settings; its code
// period comes from a shift-and-subtract division of two cycles a step and its bins are centred
// by repeated subtraction. The division runs 12 steps past the whole period, so the handoff also
// gets the fraction by which the rounded-up period overshoots. The coherent and total lengths are
// then built by repeated addition, one add per cycle, which takes at most 510 cycles a job.
module bk_acqq_build
  import bk_pkg::*;
  import bk_acq_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type acq_job_t = bk_acq_job_t
) (
    input logic clk,
    input logic rst_n,

    input logic     start,
    input logic     reacq,
    input acq_job_t software_job,
    input acq_job_t settings,

    input logic         [     SLOT_W-1:0] slot,
    input logic         [CARR_FREQ_W-1:0] carr_freq,
    input logic         [CODE_RATE_W-1:0] code_rate,
    input bk_slot_cfg_t                   slot_config,

    output logic                             done,
    output acq_job_t                         job,
    output logic     [         LENGTH_W-1:0] coherent_length,
    output logic     [         LENGTH_W-1:0] total_length,
    output logic     [                 16:0] capture_length,
    output logic                             cyclic,
    output logic     [PERIOD_FRACTION_W-1:0] period_excess
);

  localparam int unsigned PERIOD_W = 16;
  localparam int unsigned QUOTIENT_W = PERIOD_W + PERIOD_FRACTION_W;
  localparam int unsigned DIVIDE_STEPS = QUOTIENT_W;
  localparam int unsigned REMAINDER_W = CODE_RATE_W + 1;
  localparam logic [PERIOD_W-1:0] PERIOD_MAX = '1;
  localparam logic [BIN_W-1:0] BINS_MAX = BIN_W'(MAX_BINS);
  localparam logic [16:0] CAPTURE_MAX = 17'(CAPTURE_SAMPLES);
  localparam int unsigned SUM_W = 32;
  localparam int unsigned SUM_LOW_W = SUM_W / 2;
  localparam int unsigned TRIAL_LOW_W = 17;
  localparam int unsigned TRIAL_HIGH_W = REMAINDER_W - TRIAL_LOW_W;

  typedef enum logic [3:0] {
    BUILD_IDLE     = 4'd0,
    BUILD_LOAD     = 4'd1,
    BUILD_CHECK    = 4'd2,
    BUILD_DIVIDE   = 4'd3,
    BUILD_PERIOD   = 4'd4,
    BUILD_CENTER   = 4'd5,
    BUILD_COHERENT = 4'd6,
    BUILD_TOTAL    = 4'd7,
    BUILD_SPAN     = 4'd8,
    BUILD_LENGTH   = 4'd9,
    BUILD_DONE     = 4'd10
  } build_e;

  if (CAPTURE_SAMPLES != 2 ** 16) begin : g_bad_capture
    $error("The span test takes a capture of 2^16 samples, got %0d", CAPTURE_SAMPLES);
  end

  build_e state;
  logic [7:0] count;
  logic [REMAINDER_W-1:0] remainder;
  logic [QUOTIENT_W-1:0] quotient;
  logic [PERIOD_W-1:0] quotient_whole;
  logic [4:0] divide_step;
  logic divide_select;
  logic [CODE_RATE_W-1:0] divisor;
  logic [16:0] hyp_end;
  logic [16:0] span_low;
  logic span_high;
  logic first_term;

  // Zero counts are taken as one, and bins are capped at the result file's size
  function automatic acq_job_t effective(input acq_job_t raw);
    acq_job_t result;
    result = raw;
    if (raw.bin_count == '0) begin
      result.bin_count = BIN_W'(1);
    end else if (raw.bin_count > BINS_MAX) begin
      result.bin_count = BINS_MAX;
    end
    if (raw.hyp_count == '0) begin
      result.hyp_count = 16'd1;
    end
    if (raw.coherent == '0) begin
      result.coherent = 8'd1;
    end
    if (raw.noncoherent == '0) begin
      result.noncoherent = 8'd1;
    end
    if (raw.period_samples == '0) begin
      result.period_samples = 16'd1;
    end
    return result;
  endfunction

  function automatic acq_job_t from_software(input acq_job_t raw);
    acq_job_t result;
    result = effective(raw);
    result.reacq = 1'b0;
    return result;
  endfunction

  // Reacquisition job before its rate, period and centre are known
  // Only the code and stream settings of the kept config are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic acq_job_t assemble(
      input acq_job_t base, input logic [SLOT_W-1:0] target, input logic [CARR_FREQ_W-1:0] freq,
      input logic [CODE_RATE_W-1:0] rate, input bk_slot_cfg_t kept);
    acq_job_t result;
    result                = base;
    result.stream         = {kept.antenna, kept.band};
    result.reacq          = 1'b1;
    result.reuse          = 1'b0;
    result.code_src       = kept.code_src;
    result.code_lane      = LANE_W'(lane_of(target));
    result.code_index     = kept.code_index;
    result.code_length    = kept.code_length;
    result.lfsr1_init     = kept.lfsr1_init;
    result.lfsr2_init     = kept.lfsr2_init;
    result.code_rate      = rate;
    result.center_freq    = freq;
    result.capture_freq   = freq;
    result.hyp_start      = '0;
    result.target_valid   = 1'b1;
    result.target_slot    = target;
    result.period_samples = '0;
    result.hyp_count      = 16'd1;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lane of a slot by comparison, to keep a divider out of the logic
  function automatic int unsigned lane_of(input logic [SLOT_W-1:0] target);
    int unsigned lane;
    lane = 0;
    for (int l = 1; l < int'(CFG.lanes); l++) begin
      if (32'(target) >= l * CFG.slots_per_lane) begin
        lane = l;
      end
    end
    return lane;
  endfunction

  // Carry-select sum: both upper halves are formed beside the lower one, which then picks. The
  // 32-bit ripple sum of synthesis took nearly the whole period.
  function automatic logic [SUM_W-1:0] sum_select(input logic [SUM_W-1:0] a,
                                                  input logic [SUM_W-1:0] b, input logic carry);
    logic [SUM_LOW_W:0] low;
    logic [SUM_W-SUM_LOW_W-1:0] high;
    logic [SUM_W-SUM_LOW_W-1:0] high_carry;
    low = (SUM_LOW_W + 1)'(a[SUM_LOW_W-1:0]) + (SUM_LOW_W + 1)'(b[SUM_LOW_W-1:0]) +
        (SUM_LOW_W + 1)'(carry);
    high = a[SUM_W-1:SUM_LOW_W] + b[SUM_W-1:SUM_LOW_W];
    high_carry = a[SUM_W-1:SUM_LOW_W] + b[SUM_W-1:SUM_LOW_W] + 1'b1;
    return {low[SUM_LOW_W] ? high_carry : high, low[SUM_LOW_W-1:0]};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= BUILD_IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        BUILD_IDLE: begin
          if (start) begin
            state <= BUILD_LOAD;
          end
        end
        BUILD_LOAD:   state <= reacq ? BUILD_CHECK : BUILD_COHERENT;
        BUILD_CHECK:  state <= BUILD_DIVIDE;
        BUILD_DIVIDE: begin
          if (divide_step == '0) begin
            state <= BUILD_PERIOD;
          end
        end
        BUILD_PERIOD: state <= BUILD_CENTER;
        BUILD_CENTER: begin
          if (count == '0) begin
            state <= BUILD_COHERENT;
          end
        end
        BUILD_COHERENT: begin
          if (count == 8'd1) begin
            state <= BUILD_TOTAL;
          end
        end
        BUILD_TOTAL: begin
          if (count == 8'd1) begin
            state <= BUILD_SPAN;
          end
        end
        BUILD_SPAN:   state <= BUILD_LENGTH;
        BUILD_LENGTH: state <= BUILD_DONE;
        default: begin
          state <= BUILD_IDLE;
          done  <= 1'b1;
        end
      endcase
    end
  end

  // Period of a reacquisition job: ceil(length x 2^44 / rate), found as floor((length x 2^44 - 1)
  // / rate) + 1. Its top 16 bits plus one are period_samples, and the inverted low bits are the
  // excess of period_samples over the finer period. The top 30 bits of the dividend are checked
  // first, so a whole period that needs more than 16 bits clamps.
  logic overflow;
  logic [REMAINDER_W-1:0] shifted;
  logic [TRIAL_LOW_W:0] difference_low;
  logic [TRIAL_HIGH_W:0] difference_high;
  logic [TRIAL_HIGH_W:0] difference_high_borrow;
  logic [TRIAL_HIGH_W:0] trial_high;
  logic [REMAINDER_W-1:0] trial;
  logic below;

  assign shifted = {remainder[REMAINDER_W-2:0], 1'b1};
  assign quotient_whole = quotient[QUOTIENT_W-1:PERIOD_FRACTION_W];

  // The trial subtraction of a step is registered as a carry select, the low half with its borrow
  // and the high half for either borrow, and the next cycle picks the high half and then the new
  // remainder. The whole 33-bit subtraction in one cycle missed the clock at the slow corner.
  always_ff @(posedge clk) begin
    difference_low <= {1'b0, shifted[TRIAL_LOW_W-1:0]} - {1'b0, divisor[TRIAL_LOW_W-1:0]};
    difference_high <= {1'b0, shifted[REMAINDER_W-1:TRIAL_LOW_W]} -
        (TRIAL_HIGH_W + 1)'(divisor[CODE_RATE_W-1:TRIAL_LOW_W]);
    difference_high_borrow <= {1'b0, shifted[REMAINDER_W-1:TRIAL_LOW_W]} -
        (TRIAL_HIGH_W + 1)'(divisor[CODE_RATE_W-1:TRIAL_LOW_W]) - 1'b1;
  end

  assign trial_high = difference_low[TRIAL_LOW_W] ? difference_high_borrow : difference_high;
  assign trial = {trial_high[TRIAL_HIGH_W-1:0], difference_low[TRIAL_LOW_W-1:0]};
  assign below = trial_high[TRIAL_HIGH_W];

  always_ff @(posedge clk) begin
    case (state)
      BUILD_IDLE: begin
        if (start) begin
          if (reacq) begin
            job <= assemble(effective(settings), slot, carr_freq, code_rate, slot_config);
          end else begin
            job <= from_software(software_job);
          end
          period_excess <= '0;
        end
      end
      // A reacquisition job's rate, five times the slot's, is formed here to keep the add off the
      // request read
      BUILD_LOAD: begin
        if (reacq) begin
          job.code_rate <= sum_select(job.code_rate << 2, job.code_rate, 1'b0);
          divisor       <= sum_select(job.code_rate << 2, job.code_rate, 1'b0);
        end else begin
          divisor <= job.code_rate;
        end
        remainder     <= REMAINDER_W'({job.code_length - 1'b1, 16'hFFFF});
        quotient      <= '0;
        divide_step   <= 5'(DIVIDE_STEPS);
        divide_select <= 1'b0;
        count         <= job.coherent;
        first_term    <= 1'b1;
      end
      BUILD_CHECK: begin
        overflow <= job.code_length == '0 || divisor == '0 || remainder >= REMAINDER_W'(divisor);
      end
      BUILD_DIVIDE: begin
        if (divide_step != '0) begin
          divide_select <= !divide_select;
        end
        if (divide_step != '0 && divide_select) begin
          divide_step <= divide_step - 1'b1;
          if (!below) begin
            remainder <= trial;
            quotient  <= {quotient[QUOTIENT_W-2:0], 1'b1};
          end else begin
            remainder <= shifted;
            quotient  <= {quotient[QUOTIENT_W-2:0], 1'b0};
          end
        end
      end
      BUILD_PERIOD: begin
        if (job.code_length == '0) begin
          job.period_samples <= 16'd1;
          job.hyp_count      <= 16'd1;
        end else if (overflow || quotient_whole == PERIOD_MAX) begin
          job.period_samples <= PERIOD_MAX;
          job.hyp_count      <= 16'h8000;
        end else begin
          job.period_samples <= quotient_whole + 1'b1;
          job.hyp_count      <= 16'(({1'b0, quotient_whole} + 17'd2) >> 1);
          period_excess      <= ~quotient[PERIOD_FRACTION_W-1:0];
        end
        count <= 8'((job.bin_count - 1'b1) >> 1);
      end
      BUILD_CENTER: begin
        if (count != '0) begin
          job.center_freq <= sum_select(job.center_freq, ~job.bin_step, 1'b1);
          count           <= count - 1'b1;
        end else begin
          count      <= job.coherent;
          first_term <= 1'b1;
        end
      end

      // Each length starts at its first term, flagged when the count is loaded, and the flag picks
      // after the add
      BUILD_COHERENT: begin
        coherent_length <= first_term ? LENGTH_W'(job.period_samples) : sum_select(
            coherent_length, LENGTH_W'(job.period_samples), 1'b0
        );
        count <= count == 8'd1 ? job.noncoherent : count - 1'b1;
        first_term <= count == 8'd1;
      end
      BUILD_TOTAL: begin
        total_length <= first_term ? coherent_length : sum_select(
            total_length, coherent_length, 1'b0
        );
        count <= count - 1'b1;
        first_term <= 1'b0;
        hyp_end <= 17'(job.hyp_start) + 17'(job.hyp_count) - 17'd1;
      end
      // The capture is 2^16 samples, so the span needs only its low 16 bits and whether it reaches
      // that
      BUILD_SPAN: begin
        span_low <= 17'(total_length[15:0]) + 17'({hyp_end[14:0], 1'b0});
        span_high <= total_length[LENGTH_W-1:16] != '0 || hyp_end[16:15] != '0;
        cyclic <= {job.hyp_count, 1'b0} >= 17'(job.period_samples);
      end
      BUILD_LENGTH: begin
        capture_length <= span_low[16] || span_high ? CAPTURE_MAX : {1'b0, span_low[15:0]};
      end
      default: ;
    endcase
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge clk) disable iff (!rst_n) start |-> state == BUILD_IDLE;
  endproperty
  a_start_idle :
  assert property (p_start_idle);

  property p_lengths_positive;
    @(posedge clk) disable iff (!rst_n) done |-> coherent_length != '0 && total_length != '0;
  endproperty
  a_lengths_positive :
  assert property (p_lengths_positive);

  // The capture length is the span capped at the capture
  property p_capture_length;
    @(posedge clk) disable iff (!rst_n) state == BUILD_DONE |-> capture_length == (
        33'({hyp_end, 1'b0}) + 33'(total_length) >= 33'(CAPTURE_MAX) ? CAPTURE_MAX :
        17'(33'({hyp_end, 1'b0}) + 33'(total_length)));
  endproperty
  a_capture_length :
  assert property (p_capture_length);

  // A reacquisition job captures at the slot's carrier, the centre before the bins are spread
  property p_reacq_capture_freq;
    @(posedge clk) disable iff (!rst_n) state == BUILD_LOAD && reacq |->
        job.capture_freq == job.center_freq;
  endproperty
  a_reacq_capture_freq :
  assert property (p_reacq_capture_freq);
`endif

endmodule
