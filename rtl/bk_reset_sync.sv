// Reset synchronizer: asserts asynchronously, releases on clk
module bk_reset_sync #(
    parameter int unsigned STAGES = 2,
    parameter int unsigned COPIES = 1
) (
    input  logic              clk,
    input  logic              rst_n_in,
    output logic [COPIES-1:0] rst_n_out
);

  if (COPIES == 1) begin : g_single
    bk_sync #(
        .WIDTH (1),
        .STAGES(STAGES)
    ) u_sync (
        .clk  (clk),
        .rst_n(rst_n_in),
        .d    (1'b1),
        .q    (rst_n_out)
    );
  end else begin : g_copies
    if (STAGES < 2) begin : g_bad_stages
      $error("bk_reset_sync needs at least two stages, got %0d", STAGES);
    end

    // The last stage is built once per reader, all behind one first stage, so that every reader
    // releases in the same cycle and each copy drives a single net. keep stops synthesis from
    // joining the equal copies again.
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
  end

endmodule
