// Holds the assertions off until the reset stages have met their first clock edge
// In Verilator an asynchronous reset acts only on its edge, so a stage whose input starts low from
// random state keeps a random output until its first clock edge, and the unit behind it with it.
// We turn every assertion off at time zero and back on at the falling edge after that first rising
// edge, and stop the run if a stage meets the edge out of reset with its input high, because its
// unit would then run without having been reset.
module bk_reset_start (
    input logic clk,
    input logic rst_n_in,
    input logic stage_q
);

  logic clocked;
  logic checking;

  initial begin
    clocked  = 1'b0;
    checking = 1'b0;
    $assertoff;
  end

  // First rising edge
  always @(posedge clk) begin
    if (!clocked && rst_n_in && stage_q) begin
      $error("%m: reset stage met its first clock edge without a reset");
    end
    clocked <= 1'b1;
  end

  // Checks on
  always @(negedge clk) begin
    if (clocked && !checking) begin
      checking <= 1'b1;
      $asserton;
    end
  end

endmodule

bind bk_reset_stage bk_reset_start u_reset_start (
    .clk     (clk),
    .rst_n_in(rst_n_in),
    .stage_q (stage_q)
);
