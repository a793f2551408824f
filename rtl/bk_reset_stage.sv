// Registered reset stage at the boundary of a unit
// It takes the synchronized core reset, asserts at once and releases one clk edge later, so every
// unit's own reset tree starts at this flop and the net from the synchronizer drives one flop per
// unit.
module bk_reset_stage (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic stage_q;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      stage_q <= 1'b0;
    end else begin
      stage_q <= 1'b1;
    end
  end

  assign rst_n_out = stage_q;

endmodule
