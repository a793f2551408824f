// Reset synchronizer with its last stage built once for each reader
//
// Every copy sits behind the one first stage, so all readers release on the same clock edge, and
// each copy drives a single net. keep stops synthesis from joining the equal copies again.
module bk_reset_copies #(
    parameter int unsigned STAGES = 2,
    parameter int unsigned COPIES = 2
) (
    input  logic              clk,
    input  logic              rst_n_in,
    output logic [COPIES-1:0] rst_n_out
);

  if (STAGES < 2) begin : g_bad_stages
    $error("bk_reset_copies needs at least two stages, got %0d", STAGES);
  end

  logic [STAGES-2:0] chain_q;
  (* keep *)logic [COPIES-1:0] last_q;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      chain_q <= '0;
      last_q  <= '0;
    end else begin
      chain_q[0] <= 1'b1;
      for (int s = 1; s < STAGES - 1; s++) begin
        chain_q[s] <= chain_q[s-1];
      end
      last_q <= {COPIES{chain_q[STAGES-2]}};
    end
  end

  assign rst_n_out = last_q;

endmodule
