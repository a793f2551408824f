// Discriminator front end of the loop processor: normalization, the shared CORDIC and its results
//
// Each job's four vectors enter the CORDIC in consecutive steps, tagged with their context, and the
// late result turns straight around as the linear-mode ratio of the early and late magnitudes. The
// results leave as one strobe per operation with their context, and the errors that feed the gain
// multiplier are held until the next job's results replace them.
module bk_loop_disc
  import bk_pkg::*;
#(
    localparam int unsigned CTX_W = 2
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               load,
    input  logic signed [ACC_W-1:0]            prompt_i,
    input  logic signed [ACC_W-1:0]            prompt_q,
    input  logic signed [ACC_W-1:0]            slave_i,
    input  logic signed [ACC_W-1:0]            slave_q,
    input  logic signed [ACC_W-1:0]            early_i,
    input  logic signed [ACC_W-1:0]            early_q,
    input  logic signed [ACC_W-1:0]            late_i,
    input  logic signed [ACC_W-1:0]            late_q,
    input  logic                               start,
    input  logic                               prompt_step,
    input  logic                               slave_step,
    input  logic                               early_step,
    input  logic                               late_step,
    input  logic                               pair,
    input  logic        [      3:0][CTX_W-1:0] vector_ctx,
    input  logic        [     15:0]            result_old_angle,
    input  logic                               result_chain_ok,
    output logic                               result_prompt,
    output logic                               result_slave,
    output logic                               result_early,
    output logic                               result_late,
    output logic                               result_ratio,
    output logic        [CTX_W-1:0]            result_ctx,
    output logic signed [     15:0]            result_angle,
    output logic        [     31:0]            result_mag,
    output logic signed [     15:0]            prompt_carr_disc,
    output logic signed [     15:0]            prompt_freq_disc,
    output logic signed [     15:0]            slave_rel_disc,
    output logic signed [     15:0]            ratio_code_disc,
    output logic signed [     15:0]            carr_error,
    output logic signed [     15:0]            freq_error,
    output logic signed [     15:0]            code_error,
    output logic signed [     15:0]            rel_error
);

  // CORDIC operations
  typedef enum logic [2:0] {
    OP_PROMPT = 3'd0,
    OP_SLAVE  = 3'd1,
    OP_EARLY  = 3'd2,
    OP_LATE   = 3'd3,
    OP_RATIO  = 3'd4
  } cordic_op_e;

  typedef struct packed {
    cordic_op_e op;
    logic [CTX_W-1:0] ctx;
    logic signed [4:0] shift;
  } cordic_tag_t;

  // Helpers
  function automatic logic [31:0] denormalize(input logic [17:0] magnitude,
                                              input logic signed [4:0] shift);
    logic [33:0] wide;
    logic [ 4:0] left;
    if (!shift[4]) begin
      return 32'(magnitude >> shift);
    end
    left = -shift;
    wide = 34'(magnitude) << left;
    return wide[33:32] != '0 ? '1 : wide[31:0];
  endfunction

  // Angle modulo half a cycle, as a quarter-cycle error
  function automatic logic signed [15:0] fold(input logic [14:0] angle_low);
    return {angle_low[14], angle_low};
  endfunction

  // CORDIC issue
  logic                    cordic_in_valid;
  logic                    cordic_in_linear;
  logic signed [     19:0] cordic_in_x;
  logic signed [     19:0] cordic_in_y;
  cordic_tag_t             cordic_in_tag;
  logic                    cordic_out_valid;
  logic                    cordic_out_linear;
  logic signed [     15:0] cordic_out_angle;
  logic        [     17:0] cordic_out_mag;
  logic                    cordic_out_x_zero;
  cordic_tag_t             cordic_out_tag;
  logic                    cordic_next_valid;
  // Only the operation of the next result is decoded ahead
  /* verilator lint_off UNUSEDSIGNAL */
  cordic_tag_t             cordic_next_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     17:0] early_mag;

  logic                    issue_valid;
  logic        [      1:0] issue_vector;
  logic signed [     15:0] issue_norm_i;
  logic signed [     15:0] issue_norm_q;
  logic signed [      4:0] issue_shift;
  logic        [CTX_W-1:0] issue_ctx;
  logic                    issue_ratio;

  bk_loop_norm u_norm (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (load),
      .prompt_i    (prompt_i),
      .prompt_q    (prompt_q),
      .slave_i     (slave_i),
      .slave_q     (slave_q),
      .early_i     (early_i),
      .early_q     (early_q),
      .late_i      (late_i),
      .late_q      (late_q),
      .start       (start),
      .prompt_step (prompt_step),
      .slave_step  (slave_step),
      .early_step  (early_step),
      .late_step   (late_step),
      .pair        (pair),
      .issue_valid (issue_valid),
      .issue_vector(issue_vector),
      .issue_i     (issue_norm_i),
      .issue_q     (issue_norm_q),
      .issue_shift (issue_shift)
  );

  // The four vectors of a job leave in consecutive steps, so the step gives the context
  assign issue_ctx   = vector_ctx[issue_vector];
  assign issue_ratio = result_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_in_valid <= 1'b0;
    end else begin
      cordic_in_valid <= issue_valid || issue_ratio;
    end
  end

  // Two guard bits on circular inputs. The ratio takes the magnitudes as they are, and their sum
  // stays below 2^18.
  always_ff @(posedge clk) begin
    if (issue_ratio) begin
      cordic_in_linear <= 1'b1;
      cordic_in_x      <= 20'(early_mag) + 20'(cordic_out_mag);
      cordic_in_y      <= 20'(early_mag) - 20'(cordic_out_mag);
      cordic_in_tag    <= '{op: OP_RATIO, ctx: cordic_out_tag.ctx, shift: '0};
    end else begin
      cordic_in_linear <= 1'b0;
      cordic_in_x <= {{2{issue_norm_i[15]}}, issue_norm_i, 2'b00};
      cordic_in_y <= {{2{issue_norm_q[15]}}, issue_norm_q, 2'b00};
      cordic_in_tag <= '{
          op: cordic_op_e'({1'b0, issue_vector}),
          ctx: issue_ctx,
          shift: issue_shift
      };
    end
  end

  bk_cordic #(
      .TAG_W($bits(cordic_tag_t))
  ) u_cordic (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (cordic_in_valid),
      .in_linear (cordic_in_linear),
      .in_x      (cordic_in_x),
      .in_y      (cordic_in_y),
      .in_tag    (cordic_in_tag),
      .out_valid (cordic_out_valid),
      .out_linear(cordic_out_linear),
      .out_angle (cordic_out_angle),
      .out_mag   (cordic_out_mag),
      .out_x_zero(cordic_out_x_zero),
      .out_tag   (cordic_out_tag),
      .next_valid(cordic_next_valid),
      .next_tag  (cordic_next_tag)
  );

  // Results
  logic [15:0] prompt_angle;
  logic [14:0] angle_step;

  // The operation is decoded from the CORDIC's last stage, a cycle ahead. Decoded from the output
  // tag, it selected the operand of the angle difference, which synthesis shares between the
  // prompt and the slave, and missed the clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_prompt <= 1'b0;
      result_slave  <= 1'b0;
      result_early  <= 1'b0;
      result_late   <= 1'b0;
      result_ratio  <= 1'b0;
    end else begin
      result_prompt <= cordic_next_valid && cordic_next_tag.op == OP_PROMPT;
      result_slave  <= cordic_next_valid && cordic_next_tag.op == OP_SLAVE;
      result_early  <= cordic_next_valid && cordic_next_tag.op == OP_EARLY;
      result_late   <= cordic_next_valid && cordic_next_tag.op == OP_LATE;
      result_ratio  <= cordic_next_valid && cordic_next_tag.op == OP_RATIO;
    end
  end

  assign result_ctx    = cordic_out_tag.ctx;
  assign result_angle  = cordic_out_angle;
  assign angle_step = 15'(cordic_out_angle - result_old_angle);
  assign result_mag = denormalize(cordic_out_mag, cordic_out_tag.shift);

  assign prompt_carr_disc = fold(cordic_out_angle[14:0]);
  assign prompt_freq_disc = result_chain_ok ? fold(angle_step) : '0;
  assign slave_rel_disc = cordic_out_angle - prompt_angle;
  assign ratio_code_disc = cordic_out_x_zero ? '0 : cordic_out_angle;

  // Discriminators
  always_ff @(posedge clk) begin
    if (result_prompt) begin
      prompt_angle <= cordic_out_angle;
      carr_error   <= prompt_carr_disc;
      freq_error   <= prompt_freq_disc;
      rel_error    <= '0;
    end
    if (result_slave) begin
      rel_error <= slave_rel_disc;
    end
    if (result_early) begin
      early_mag <= cordic_out_mag;
    end
    if (result_ratio) begin
      code_error <= ratio_code_disc;
    end
  end

`ifndef SYNTHESIS
  property p_results_decoded;
    @(posedge clk) disable iff (!rst_n)
      result_prompt == (cordic_out_valid && cordic_out_tag.op == OP_PROMPT)
      && result_slave == (cordic_out_valid && cordic_out_tag.op == OP_SLAVE)
      && result_early == (cordic_out_valid && cordic_out_tag.op == OP_EARLY)
      && result_late == (cordic_out_valid && cordic_out_tag.op == OP_LATE)
      && result_ratio == (cordic_out_valid && cordic_out_tag.op == OP_RATIO);
  endproperty
  a_results_decoded :
  assert property (p_results_decoded);

  property p_ratio_is_linear;
    @(posedge clk) disable iff (!rst_n)
      cordic_out_valid |-> cordic_out_linear == (cordic_out_tag.op == OP_RATIO);
  endproperty
  a_ratio_is_linear :
  assert property (p_ratio_is_linear);
`endif

endmodule
