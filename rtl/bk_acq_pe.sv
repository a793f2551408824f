// One element of the acquisition chain
//
// The wiped sample passes through one register and the code sample through three, so the element
// meets the code two samples later than its upstream neighbour. It sums the sample times the code
// over each coherent interval, keeps the saturated magnitudes of the two sums, and during the next
// interval adds their squares into the noncoherent power one bit per cycle.
module bk_acq_pe
  import bk_pkg::*;
  import bk_acq_pkg::*;
#(
    parameter type iq_t = bk_iq_t
) (
    input  logic                clk,
    input  logic                rst_n,
    input  iq_t                 sample_in,
    input  code_t               code_in,
    output iq_t                 sample_out,
    output code_t               code_out,
    output logic  [POWER_W-1:0] power
);

  localparam int unsigned TERM_W = SAMPLE_W + 1;
  localparam int unsigned PARTIAL_W = MAGNITUDE_W;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned HALF_STEPS = 32;
  localparam logic [MAGNITUDE_W-1:0] MAGNITUDE_MAX = '1;

  // Stream registers
  iq_t sample_q;
  code_t [2:0] code_q;

  always_ff @(posedge clk) begin
    sample_q <= sample_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q <= '0;
    end else begin
      code_q <= {code_q[1:0], code_in};
    end
  end

  assign sample_out = sample_q;
  assign code_out   = code_q[2];

  // Coherent sums
  logic signed [COHERENT_W-1:0] sum_i;
  logic signed [COHERENT_W-1:0] sum_q;
  logic signed [TERM_W-1:0] term_i;
  logic signed [TERM_W-1:0] term_q;
  logic fresh;
  logic latch;
  logic latch_last;

  // The sample times the code is formed from the upstream registers and registered beside
  // sample_q and code_q[0], and a fresh interval picks the term after the add rather than clearing
  // the sum in front of it, so that the adders start from flops and not from the fan-out of the
  // code chip or of fresh
  always_ff @(posedge clk) begin
    term_i <= code_in.chip ? -TERM_W'(sample_in.i) : TERM_W'(sample_in.i);
    term_q <= code_in.chip ? -TERM_W'(sample_in.q) : TERM_W'(sample_in.q);
  end

  // The term is added to the low bits only, and the upper bits step by one up, one down or not at
  // all. Written as a plain add of the sign-extended term, the sum became a 20-bit ripple with
  // fresh in front of it and missed the clock.
  localparam int unsigned UPPER_W = COHERENT_W - TERM_W;

  function automatic logic [COHERENT_W-1:0] accumulate(input logic [COHERENT_W-1:0] sum,
                                                       input logic [TERM_W-1:0] term);
    logic [TERM_W:0] low;
    logic [UPPER_W-1:0] upper;
    logic [UPPER_W-1:0] upper_up;
    logic [UPPER_W-1:0] upper_down;
    logic ones_below;
    logic zeros_below;
    low = {1'b0, sum[TERM_W-1:0]} + {1'b0, term};
    upper = sum[COHERENT_W-1:TERM_W];
    ones_below = 1'b1;
    zeros_below = 1'b1;
    for (int unsigned k = 0; k < UPPER_W; k++) begin
      upper_up[k] = upper[k] ^ ones_below;
      upper_down[k] = upper[k] ^ zeros_below;
      ones_below = ones_below & upper[k];
      zeros_below = zeros_below & !upper[k];
    end
    // A carry out of the low bits steps up and a negative term steps down, and both cancel
    if (low[TERM_W] && !term[TERM_W-1]) begin
      return {upper_up, low[TERM_W-1:0]};
    end else if (!low[TERM_W] && term[TERM_W-1]) begin
      return {upper_down, low[TERM_W-1:0]};
    end
    return {upper, low[TERM_W-1:0]};
  endfunction

  always_ff @(posedge clk) begin
    if (code_q[0].valid) begin
      sum_i <= fresh ? COHERENT_W'(term_i) : accumulate(sum_i, term_i);
      sum_q <= fresh ? COHERENT_W'(term_q) : accumulate(sum_q, term_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh      <= 1'b1;
      latch      <= 1'b0;
      latch_last <= 1'b0;
    end else begin
      latch <= code_q[0].valid && code_q[0].coherent_end;
      if (code_q[0].valid) begin
        fresh      <= code_q[0].coherent_end;
        latch_last <= code_q[0].pass_end;
      end
    end
  end

  // Saturated magnitudes, taken the cycle after the interval ends
  function automatic logic [MAGNITUDE_W-1:0] magnitude(input logic signed [COHERENT_W-1:0] value);
    logic [COHERENT_W-1:0] absolute;
    absolute = value[COHERENT_W-1] ? COHERENT_W'(-value) : COHERENT_W'(value);
    return absolute[COHERENT_W-1:MAGNITUDE_W] != '0 ? MAGNITUDE_MAX : absolute[MAGNITUDE_W-1:0];
  endfunction

  logic [MAGNITUDE_W-1:0] magnitude_i;
  logic [MAGNITUDE_W-1:0] magnitude_q;
  logic [MAGNITUDE_W-1:0] latched_i;

  assign latched_i = magnitude(sum_i);

  // Bit-serial squares
  // The product of the operand with itself leaves LSB first from a serial-parallel multiplier and
  // is added into the power, which rotates right one bit per cycle. Each square takes 32 cycles,
  // I first, then Q, so the power is back in place after both. The operand is always the I
  // register, which takes the Q magnitude halfway, and the next multiplier bit is picked a cycle
  // ahead; both keep the PE's longest path to one 16-bit add.
  logic squaring;
  logic [STEP_W-1:0] step;
  logic square_last;
  logic restart_power;
  logic saturated;
  logic fix;
  logic [PARTIAL_W-1:0] partial;
  logic carry;
  logic [POWER_W-1:0] power_q;

  logic [4:0] half_step;
  logic [4:0] next_half_step;
  logic multiplier_bit;
  logic [PARTIAL_W:0] partial_sum;
  logic product_bit;
  logic power_bit;
  logic carry_in;
  logic sum_bit;
  logic carry_out;

  assign half_step = step[4:0];
  assign next_half_step = half_step + 1'b1;
  assign partial_sum = {1'b0, partial} + (multiplier_bit ? {1'b0, magnitude_i} : '0);
  assign product_bit = partial_sum[0];
  assign power_bit = restart_power && !step[5] ? 1'b0 : power_q[0];
  assign carry_in = half_step == '0 ? 1'b0 : carry;
  assign sum_bit = power_bit ^ product_bit ^ carry_in;
  assign carry_out = (power_bit & product_bit) | (power_bit & carry_in) | (product_bit & carry_in);

  // Operand, next multiplier bit and partial product
  // The partial product is not cleared between the two squares, because a 30-bit product leaves it
  // empty by the end of the first.
  always_ff @(posedge clk) begin
    if (latch) begin
      magnitude_i    <= latched_i;
      magnitude_q    <= magnitude(sum_q);
      multiplier_bit <= latched_i[0];
      partial        <= '0;
    end else if (squaring) begin
      partial <= partial_sum[PARTIAL_W:1];
      if (half_step == 5'(HALF_STEPS - 1)) begin
        magnitude_i    <= magnitude_q;
        multiplier_bit <= magnitude_q[0];
      end else begin
        multiplier_bit <= next_half_step < 5'(MAGNITUDE_W) ? magnitude_i[next_half_step[3:0]] : 1'b0;
      end
    end
  end

  // Power, rotated one bit per cycle
  always_ff @(posedge clk) begin
    if (squaring) begin
      carry   <= carry_out;
      power_q <= {sum_bit, power_q[POWER_W-1:1]};
    end else if (fix && saturated) begin
      power_q <= '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      squaring      <= 1'b0;
      step          <= '0;
      square_last   <= 1'b0;
      restart_power <= 1'b1;
      saturated     <= 1'b0;
      fix           <= 1'b0;
    end else begin
      fix <= squaring && step == STEP_W'(2 * HALF_STEPS - 1);
      if (latch) begin
        squaring    <= 1'b1;
        step        <= '0;
        square_last <= latch_last;
        saturated   <= 1'b0;
      end else if (squaring) begin
        step <= step + 1'b1;
        if (half_step == 5'(HALF_STEPS - 1) && carry_out) begin
          saturated <= 1'b1;
        end
        if (step == STEP_W'(2 * HALF_STEPS - 1)) begin
          squaring      <= 1'b0;
          restart_power <= square_last;
        end
      end
    end
  end

  assign power = power_q;

`ifndef SYNTHESIS
  // A new interval must not end while the previous squares are still being added
  property p_accumulate_exact;
    @(posedge clk) disable iff (!rst_n) code_q[0].valid && !fresh |-> accumulate(
        sum_i, term_i
    ) == sum_i + COHERENT_W'(term_i) && accumulate(
        sum_q, term_q
    ) == sum_q + COHERENT_W'(term_q);
  endproperty
  a_accumulate_exact :
  assert property (p_accumulate_exact);

  property p_latch_idle;
    @(posedge clk) disable iff (!rst_n) latch |-> !squaring;
  endproperty
  a_latch_idle :
  assert property (p_latch_idle);

  property p_pass_end_is_interval_end;
    @(posedge clk) disable iff (!rst_n) code_in.valid && code_in.pass_end |-> code_in.coherent_end;
  endproperty
  a_pass_end_is_interval_end :
  assert property (p_pass_end_is_interval_end);

  property p_invalid_has_no_marks;
    @(posedge clk) disable iff (!rst_n)
        !code_in.valid |-> !code_in.coherent_end && !code_in.pass_end;
  endproperty
  a_invalid_has_no_marks :
  assert property (p_invalid_has_no_marks);
`endif

endmodule
