// Simulation form of the arbiter half of the dump proof, bound into bk_corr_dump_arb
module bk_corr_dump_arb_checker #(
    parameter int unsigned LANES = 4,
    parameter type dump_t = bk_pkg::bk_dump_t,
    localparam int unsigned LANE_INDEX_W = LANES > 1 ? $clog2(LANES) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic  [LANES-1:0] not_empty,
    input logic  [LANES-1:0] pop,
    input dump_t [LANES-1:0] pop_data,
    input logic              dump_valid,
    input logic              dump_ready,
    input dump_t             dump
);

  // Each popped dump arrives from its lane in the next cycle and must be the next one delivered
  logic output_stalled;
  logic popped_before;
  logic [LANE_INDEX_W-1:0] popped_lane;
  logic [1:0] owed;
  dump_t owed_dump;
  logic deliver;
  logic [31:0] deliveries;

  assign output_stalled = dump_valid && !dump_ready;
  assign deliver = dump_valid && dump_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_before <= 1'b0;
      popped_lane   <= '0;
      owed          <= '0;
      deliveries    <= '0;
    end else begin
      popped_before <= pop != '0;
      for (int l = 0; l < LANES; l++) begin
        if (pop[l]) begin
          popped_lane <= LANE_INDEX_W'(l);
        end
      end
      owed       <= owed + 2'(pop != '0) - 2'(deliver);
      deliveries <= deliveries + 32'(deliver);
    end
  end

  always_ff @(posedge clk) begin
    if (popped_before) begin
      owed_dump <= pop_data[popped_lane];
    end
  end

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop));

  a_no_pop_of_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (pop & ~not_empty) == '0);

  a_no_extra_delivery :
  assert property (@(posedge clk) disable iff (!rst_n) deliver |-> owed != '0);

  a_owed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= 2'd1);

  a_delivered_as_popped :
  assert property (@(posedge clk) disable iff (!rst_n)
      popped_before |=> dump_valid && dump == owed_dump);

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) output_stalled |=> dump_valid && $stable(
      dump
  ));

  // Round-robin service bounds
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [7:0] passed_over;
    logic [7:0] waited;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_over <= '0;
        waited      <= '0;
      end else if (!not_empty[l] || pop[l]) begin
        passed_over <= '0;
        waited      <= '0;
      end else begin
        passed_over <= passed_over + 8'(pop != '0);
        waited      <= waited + 8'(!output_stalled);
      end
    end

    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) passed_over <= 8'(LANES - 1));

    a_served_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) waited <= 8'(2 * LANES - 1));
  end

endmodule
