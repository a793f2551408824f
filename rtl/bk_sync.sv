// Multi-stage synchronizer for signals entering the clk domain
module bk_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  if (STAGES < 2) begin : g_bad_stages
    $error("bk_sync needs at least two stages, got %0d", STAGES);
  end

  // The last stage is a variable of its own so a reset synchronizer output is never read as data
  logic [WIDTH-1:0] chain_q[STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGES - 1; s++) begin
        chain_q[s] <= '0;
      end
      q <= '0;
    end else begin
      chain_q[0] <= d;
      for (int s = 1; s < STAGES - 1; s++) begin
        chain_q[s] <= chain_q[s-1];
      end
      q <= chain_q[STAGES-2];
    end
  end

endmodule
