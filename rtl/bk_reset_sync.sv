// Reset synchronizer: asserts asynchronously, releases on clk
module bk_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  bk_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n_in),
      .d    (1'b1),
      .q    (rst_n_out)
  );

endmodule
