// Pipelined vectoring CORDIC, circular or linear per operation
//
// One iteration per stage, 16 iterations, so a new vector can enter every cycle and each carries its
// own mode and tag. Circular mode turns a left-half-plane vector by half a cycle first and returns the
// four-quadrant angle in 2^-16 cycle and the magnitude with the gain left in. Linear mode drives y to
// zero against a fixed x and returns y/x in 2^-14 units, which is how the DLL ratio avoids a divide.
module bk_cordic
  import bk_pkg::*;
#(
    parameter  int unsigned TAG_W = 8,
    localparam int unsigned XY_W  = 20,
    localparam int unsigned MAG_W = 18
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic                    in_linear,
    input  logic signed [ XY_W-1:0] in_x,
    input  logic signed [ XY_W-1:0] in_y,
    input  logic        [TAG_W-1:0] in_tag,
    output logic                    out_valid,
    output logic                    out_linear,
    output logic signed [     15:0] out_angle,
    output logic        [MAG_W-1:0] out_mag,
    output logic                    out_x_zero,
    output logic        [TAG_W-1:0] out_tag,
    output logic                    next_valid,
    output logic        [TAG_W-1:0] next_tag
);

  localparam int unsigned Z_W = 20;
  localparam int unsigned ITERATIONS = 16;
  localparam int unsigned STAGES = ITERATIONS + 1;

  // atan(2^-i) in 2^-20 cycle, rounded
  localparam logic [Z_W-1:0] ATAN_TABLE[ITERATIONS] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20,
      20'd10,
      20'd5
  };

  localparam logic [Z_W-1:0] HALF_CYCLE = 20'h80000;
  localparam logic [Z_W-1:0] ROUND_ANGLE = 20'd8;

  // Stage 0 is the pre-rotation, stage i + 1 the result of iteration i. The angle runs one stage
  // behind x and y: stage i + 1 holds z up to iteration i - 1 and the direction of iteration i, which
  // keeps the angle adder off the fan-out of the sign of y.
  logic                    stage_valid [STAGES];
  logic                    stage_linear[STAGES];
  logic        [TAG_W-1:0] stage_tag   [STAGES];
  logic signed [ XY_W-1:0] stage_x     [STAGES];
  logic signed [ XY_W-1:0] stage_y     [STAGES];
  logic        [  Z_W-1:0] stage_z     [STAGES];
  logic                    stage_down  [STAGES];

  // Sum with a carry in, with the carries from a parallel prefix (Kogge-Stone). Synthesis builds
  // the x and y updates as ripple adders behind the select of the direction, with or without a
  // carry-select split, and those missed the clock.
  function automatic logic [XY_W-1:0] prefix_add(input logic [XY_W-1:0] a, input logic [XY_W-1:0] b,
                                                 input logic carry_in);
    logic [XY_W-1:0] generate_bits;
    logic [XY_W-1:0] propagate_bits;
    generate_bits = a & b;
    propagate_bits = a ^ b;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    // Downward within a level, so each node reads its partner from the level before
    for (int unsigned distance = 1; distance < XY_W; distance = distance * 2) begin
      for (int unsigned k = XY_W - 1; k >= distance; k--) begin
        generate_bits[k]  = generate_bits[k] | (propagate_bits[k] & generate_bits[k-distance]);
        propagate_bits[k] = propagate_bits[k] & propagate_bits[k-distance];
      end
    end
    return a ^ b ^ {generate_bits[XY_W-2:0], carry_in};
  endfunction

  // Pre-rotation
  logic                   turn;
  logic signed [XY_W-1:0] start_x;
  logic signed [XY_W-1:0] start_y;
  logic        [ Z_W-1:0] start_z;

  assign turn    = !in_linear && in_x[XY_W-1];
  assign start_x = turn ? -in_x : in_x;
  assign start_y = turn ? -in_y : in_y;
  // The rounding constant of the output goes in here, since z only ever adds modulo 2^20
  assign start_z = turn ? HALF_CYCLE + ROUND_ANGLE : ROUND_ANGLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
    end else begin
      stage_valid[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_linear[0] <= in_linear;
    stage_tag[0]    <= in_tag;
    stage_x[0]      <= start_x;
    stage_y[0]      <= start_y;
    stage_z[0]      <= start_z;
    stage_down[0]   <= 1'b0;
  end

  // Iterations
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iteration
    logic                   y_negative;
    logic signed [XY_W-1:0] shifted_x;
    logic signed [XY_W-1:0] shifted_y;
    logic                   round_x;
    logic                   round_y;
    logic signed [XY_W-1:0] next_x;
    logic signed [XY_W-1:0] next_y;
    logic        [ Z_W-1:0] next_z;

    assign y_negative = stage_y[i][XY_W-1];
    assign shifted_x  = stage_x[i] >>> i;
    assign shifted_y  = stage_y[i] >>> i;

    // Angle step of the previous iteration
    if (i == 0) begin : g_no_angle
      assign next_z = stage_z[i];
    end else begin : g_angle
      logic [Z_W-1:0] z_step;

      assign z_step = stage_linear[i] ? Z_W'(1 << (19 - i)) : ATAN_TABLE[i-1];
      assign next_z = stage_down[i] ? stage_z[i] - z_step : stage_z[i] + z_step;
    end

    // Shifts round half up
    if (i == 0) begin : g_exact
      assign round_x = 1'b0;
      assign round_y = 1'b0;
    end else begin : g_rounded
      assign round_x = stage_x[i][i-1];
      assign round_y = stage_y[i][i-1];
    end

    // The rounding bit goes in as the carry, so that each update is a single add, and the sign of y
    // picks the operand in front of it
    assign next_x = stage_linear[i] ? stage_x[i] : prefix_add(
        stage_x[i], y_negative ? ~shifted_y : shifted_y, y_negative ? !round_y : round_y
    );
    assign next_y = prefix_add(
        stage_y[i], y_negative ? shifted_x : ~shifted_x, y_negative ? round_x : !round_x
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid[i+1] <= 1'b0;
      end else begin
        stage_valid[i+1] <= stage_valid[i];
      end
    end

    always_ff @(posedge clk) begin
      stage_linear[i+1] <= stage_linear[i];
      stage_tag[i+1]    <= stage_tag[i];
      stage_x[i+1]      <= next_x;
      stage_y[i+1]      <= next_y;
      stage_z[i+1]      <= next_z;
      stage_down[i+1]   <= y_negative;
    end

`ifndef SYNTHESIS
    // The next x and y are formed again one bit wider, so a wrap in the 20-bit datapath shows up
    logic                 y_positive;
    logic signed [XY_W:0] x_step;
    logic signed [XY_W:0] y_step;
    logic signed [XY_W:0] wide_x;
    logic signed [XY_W:0] wide_y;

    assign y_positive = !stage_y[i][XY_W-1];
    assign x_step = (XY_W + 1)'(shifted_y) + (XY_W + 1)'(round_y);
    assign y_step = (XY_W + 1)'(shifted_x) + (XY_W + 1)'(round_x);
    assign wide_x = stage_linear[i] ? (XY_W + 1)'(stage_x[i])
                  : y_positive ? (XY_W + 1)'(stage_x[i]) + x_step
                  : (XY_W + 1)'(stage_x[i]) - x_step;
    assign wide_y = y_positive ? (XY_W + 1)'(stage_y[i]) - y_step
                  : (XY_W + 1)'(stage_y[i]) + y_step;

    property p_no_overflow;
      @(posedge clk) disable iff (!rst_n)
        stage_valid[i] |-> wide_x == (XY_W + 1)'(next_x) && wide_y == (XY_W + 1)'(next_y);
    endproperty
    a_no_overflow :
    assert property (p_no_overflow);

    property p_x_not_negative;
      @(posedge clk) disable iff (!rst_n) stage_valid[i] |-> !stage_x[i][XY_W-1];
    endproperty
    a_x_not_negative :
    assert property (p_x_not_negative);
`endif
  end

  // Last angle step, and the results
  logic [Z_W-1:0] last_step;
  // The low four bits of z lie below the resolution of the output angle
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Z_W-1:0] final_z;
  /* verilator lint_on UNUSEDSIGNAL */

  assign last_step = stage_linear[STAGES-1] ? Z_W'(1 << (19 - ITERATIONS)) : ATAN_TABLE[ITERATIONS-1];
  assign final_z   = stage_down[STAGES-1] ? stage_z[STAGES-1] - last_step
                   : stage_z[STAGES-1] + last_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage_valid[STAGES-1];
    end
  end

  // The result of the next cycle, for users that decode its tag ahead
  assign next_valid = stage_valid[STAGES-1];
  assign next_tag   = stage_tag[STAGES-1];

  always_ff @(posedge clk) begin
    out_linear <= stage_linear[STAGES-1];
    out_tag    <= stage_tag[STAGES-1];
    out_angle  <= final_z[Z_W-1:4];
    out_mag    <= MAG_W'((stage_x[STAGES-1] + XY_W'(2)) >>> 2);
    out_x_zero <= stage_x[STAGES-1] == '0;
  end

`ifndef SYNTHESIS
  property p_input_known;
    @(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
        {in_linear, in_x, in_y}
    );
  endproperty
  a_input_known :
  assert property (p_input_known);

  property p_linear_x_not_negative;
    @(posedge clk) disable iff (!rst_n) in_valid && in_linear |-> !in_x[XY_W-1];
  endproperty
  a_linear_x_not_negative :
  assert property (p_linear_x_not_negative);

  // The largest circular input is 2^17 per component, which keeps K times the length below 2^19
  property p_circular_input_range;
    @(posedge clk) disable iff (!rst_n)
      in_valid && !in_linear |->
        in_x >= -(XY_W'(1) <<< 17) && in_x <= (XY_W'(1) <<< 17) &&
        in_y >= -(XY_W'(1) <<< 17) && in_y <= (XY_W'(1) <<< 17);
  endproperty
  a_circular_input_range :
  assert property (p_circular_input_range);

  property p_linear_ratio_range;
    @(posedge clk) disable iff (!rst_n) in_valid && in_linear |-> in_y <= in_x && in_y >= -in_x;
  endproperty
  a_linear_ratio_range :
  assert property (p_linear_ratio_range);
`endif

endmodule
