// Normalizer in front of the loop processor's CORDIC
//
// A job's accumulators are held from its acceptance until its prompt enters the CORDIC, and the
// other three vectors then wait normalized. Each vector is scaled by a power of two so that its
// larger component lands in [2^14, 2^15), with early and late sharing one shift, and the vectors go
// out one per cycle in the order prompt, slave, early, late.
module bk_loop_norm
  import bk_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    load,
    input  logic signed [ACC_W-1:0] prompt_i,
    input  logic signed [ACC_W-1:0] prompt_q,
    input  logic signed [ACC_W-1:0] slave_i,
    input  logic signed [ACC_W-1:0] slave_q,
    input  logic signed [ACC_W-1:0] early_i,
    input  logic signed [ACC_W-1:0] early_q,
    input  logic signed [ACC_W-1:0] late_i,
    input  logic signed [ACC_W-1:0] late_q,
    input  logic                    start,
    input  logic                    prompt_step,
    input  logic                    slave_step,
    input  logic                    early_step,
    input  logic                    late_step,
    input  logic                    pair,
    output logic                    issue_valid,
    output logic        [      1:0] issue_vector,
    output logic signed [     15:0] issue_i,
    output logic signed [     15:0] issue_q,
    output logic signed [      4:0] issue_shift
);

  localparam logic [1:0] VECTOR_PROMPT = 2'd0;
  localparam logic [1:0] VECTOR_SLAVE = 2'd1;
  localparam logic [1:0] VECTOR_EARLY = 2'd2;
  localparam logic [1:0] VECTOR_LATE = 2'd3;

  // Magnitude that keeps -2^n in n bits
  function automatic logic [30:0] ones_magnitude(input logic signed [ACC_W-1:0] value);
    return value[ACC_W-1] ? ~value[30:0] : value[30:0];
  endfunction

  function automatic logic signed [4:0] norm_shift(input logic [30:0] magnitude);
    logic [4:0] length;
    length = '0;
    for (int unsigned bit_index = 0; bit_index < 31; bit_index++) begin
      if (magnitude[bit_index]) begin
        length = 5'(bit_index + 1);
      end
    end
    return 5'(6'sd15 - $signed({1'b0, length}));
  endfunction

  function automatic logic signed [15:0] normalize(input logic signed [ACC_W-1:0] value,
                                                   input logic signed [4:0] shift);
    logic signed [47:0] wide;
    logic        [ 5:0] amount;
    wide   = {value, 16'b0};
    amount = 6'd16 - {shift[4], shift};
    return 16'(wide >>> amount);
  endfunction

  // Held accumulators
  logic signed [ACC_W-1:0] held_prompt_i;
  logic signed [ACC_W-1:0] held_prompt_q;
  logic signed [ACC_W-1:0] held_slave_i;
  logic signed [ACC_W-1:0] held_slave_q;
  logic signed [ACC_W-1:0] held_early_i;
  logic signed [ACC_W-1:0] held_early_q;
  logic signed [ACC_W-1:0] held_late_i;
  logic signed [ACC_W-1:0] held_late_q;

  always_ff @(posedge clk) begin
    if (load) begin
      held_prompt_i <= prompt_i;
      held_prompt_q <= prompt_q;
      held_slave_i  <= slave_i;
      held_slave_q  <= slave_q;
      held_early_i  <= early_i;
      held_early_q  <= early_q;
      held_late_i   <= late_i;
      held_late_q   <= late_q;
    end
  end

  // Shifts
  logic signed [4:0] shift_prompt;
  logic signed [4:0] shift_slave;
  logic signed [4:0] shift_pair;

  always_ff @(posedge clk) begin
    if (start) begin
      shift_prompt <= norm_shift(ones_magnitude(held_prompt_i) | ones_magnitude(held_prompt_q));
      shift_slave <= norm_shift(ones_magnitude(held_slave_i) | ones_magnitude(held_slave_q));
      shift_pair <= norm_shift(
          ones_magnitude(
              held_early_i
          ) | ones_magnitude(
              held_early_q
          ) | ones_magnitude(
              held_late_i
          ) | ones_magnitude(
              held_late_q)
      );
    end
  end

  // Every vector is normalized in the prompt's step, and the other three wait in flops for their
  // own steps. Normalized in their steps, they shared two shifters behind the step select, which
  // missed the clock.
  logic signed [15:0] norm_prompt_i;
  logic signed [15:0] norm_prompt_q;
  logic signed [15:0] queued_slave_i;
  logic signed [15:0] queued_slave_q;
  logic signed [15:0] queued_early_i;
  logic signed [15:0] queued_early_q;
  logic signed [15:0] queued_late_i;
  logic signed [15:0] queued_late_q;

  assign norm_prompt_i = normalize(held_prompt_i, shift_prompt);
  assign norm_prompt_q = normalize(held_prompt_q, shift_prompt);

  always_ff @(posedge clk) begin
    if (prompt_step) begin
      queued_slave_i <= normalize(held_slave_i, shift_slave);
      queued_slave_q <= normalize(held_slave_q, shift_slave);
      queued_early_i <= normalize(held_early_i, shift_pair);
      queued_early_q <= normalize(held_early_q, shift_pair);
      queued_late_i  <= normalize(held_late_i, shift_pair);
      queued_late_q  <= normalize(held_late_q, shift_pair);
    end
  end

  // One vector per cycle
  always_comb begin
    issue_valid  = 1'b0;
    issue_vector = VECTOR_PROMPT;
    issue_i      = norm_prompt_i;
    issue_q      = norm_prompt_q;
    issue_shift  = shift_prompt;
    if (prompt_step) begin
      issue_valid = 1'b1;
    end else if (slave_step) begin
      issue_valid  = pair;
      issue_vector = VECTOR_SLAVE;
      issue_i      = queued_slave_i;
      issue_q      = queued_slave_q;
      issue_shift  = shift_slave;
    end else if (early_step) begin
      issue_valid  = 1'b1;
      issue_vector = VECTOR_EARLY;
      issue_i      = queued_early_i;
      issue_q      = queued_early_q;
      issue_shift  = shift_pair;
    end else if (late_step) begin
      issue_valid  = 1'b1;
      issue_vector = VECTOR_LATE;
      issue_i      = queued_late_i;
      issue_q      = queued_late_q;
      issue_shift  = shift_pair;
    end
  end

`ifndef SYNTHESIS
  property p_one_step;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {start, prompt_step, slave_step, early_step, late_step}
    );
  endproperty
  a_one_step :
  assert property (p_one_step);

  // A prompt that is not zero leaves with its larger component at 2^14 or above
  logic issued_not_zero;

  assign issued_not_zero = issue_vector == VECTOR_PROMPT ? held_prompt_i != '0 || held_prompt_q != '0
                         : held_slave_i != '0 || held_slave_q != '0;

  property p_normalized;
    @(posedge clk) disable iff (!rst_n)
      issue_valid && issue_vector <= VECTOR_SLAVE && issued_not_zero |->
        (issue_i >= 16'sd16384 || issue_i <= -16'sd16384
         || issue_q >= 16'sd16384 || issue_q <= -16'sd16384);
  endproperty
  a_normalized :
  assert property (p_normalized);
`endif

endmodule
