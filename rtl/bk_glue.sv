// Reset release and parity total of bk_top
//
// The core reset synchronizer builds its last stage once for each unit and once for the parity
// registers here, so every unit leaves reset on the same edge and no reset net crosses the die.
// The sample-side reset has its own synchronizer. The parity counts of the three units are
// registered as they arrive and their sum is registered again, so neither the unit outputs nor the
// host registers see the adder.
module bk_glue #(
    parameter int unsigned UNIT_RESETS  = 11,
    parameter int unsigned CORR_COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic fe_clk,
    input logic fe_rst_n,

    output logic [UNIT_RESETS-1:0] unit_rst_n,
    output logic                   fe_side_rst_n,

    input  logic [CORR_COUNT_W-1:0] corr_parity_count,
    input  logic [            31:0] lock_parity_count,
    input  logic [            31:0] integ_parity_count,
    output logic [            31:0] parity_total
);

  // Reset release
  logic [UNIT_RESETS:0] core_rst_n;
  logic glue_rst_n;

  bk_reset_copies #(
      .COPIES(UNIT_RESETS + 1)
  ) u_core_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  assign unit_rst_n = core_rst_n[UNIT_RESETS-1:0];
  assign glue_rst_n = core_rst_n[UNIT_RESETS];

  bk_reset_sync u_fe_reset (
      .clk      (fe_clk),
      .rst_n_in (fe_rst_n),
      .rst_n_out(fe_side_rst_n)
  );

  // Parity total
  logic [31:0] corr_parity_held;
  logic [31:0] lock_parity_held;
  logic [31:0] integ_parity_held;

  always_ff @(posedge clk or negedge glue_rst_n) begin
    if (!glue_rst_n) begin
      corr_parity_held  <= '0;
      lock_parity_held  <= '0;
      integ_parity_held <= '0;
      parity_total      <= '0;
    end else begin
      corr_parity_held  <= 32'(corr_parity_count);
      lock_parity_held  <= lock_parity_count;
      integ_parity_held <= integ_parity_count;
      parity_total      <= corr_parity_held + lock_parity_held + integ_parity_held;
    end
  end

`ifndef SYNTHESIS
  a_total_of_held :
  assert property (@(posedge clk) disable iff (!rst_n) parity_total == $past(
      corr_parity_held + lock_parity_held + integ_parity_held
  ));

  a_units_release_together :
  assert property (@(posedge clk) disable iff (!rst_n) unit_rst_n == '0 || unit_rst_n == '1);
`endif

endmodule
