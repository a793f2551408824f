// Round-robin arbiter of the lane dump FIFOs into one output register
module bk_corr_dump_arb #(
    parameter int unsigned LANES = 4,
    parameter type dump_t = bk_pkg::bk_dump_t,
    localparam int unsigned LANE_INDEX_W = LANES > 1 ? $clog2(LANES) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic  [LANES-1:0] not_empty,
    output logic  [LANES-1:0] pop,
    input  dump_t [LANES-1:0] pop_data,
    output logic              dump_valid,
    input  logic              dump_ready,
    output dump_t             dump
);

  logic [LANE_INDEX_W-1:0] last;
  logic in_flight;
  logic [LANE_INDEX_W-1:0] flight_lane;
  logic can_pop;
  logic found;
  logic [LANE_INDEX_W-1:0] chosen;

  assign can_pop = !in_flight && (!dump_valid || dump_ready);

  // First non-empty lane after the last one served
  always_comb begin
    found  = 1'b0;
    chosen = '0;
    for (int unsigned step = 1; step <= LANES; step++) begin
      if (!found && not_empty[(32'(last)+step)%LANES]) begin
        found  = 1'b1;
        chosen = LANE_INDEX_W'((32'(last) + step) % LANES);
      end
    end
  end

  always_comb begin
    pop = '0;
    if (can_pop && found) begin
      pop[chosen] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last <= LANE_INDEX_W'(LANES - 1);
      in_flight <= 1'b0;
      flight_lane <= '0;
      dump_valid <= 1'b0;
      dump <= '0;
    end else begin
      in_flight <= can_pop && found;
      if (can_pop && found) begin
        last <= chosen;
        flight_lane <= chosen;
      end
      if (in_flight) begin
        dump_valid <= 1'b1;
        dump <= pop_data[flight_lane];
      end else if (dump_ready) begin
        dump_valid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  property p_dump_held;
    @(posedge clk) disable iff (!rst_n) dump_valid && !dump_ready |=> dump_valid && $stable(
        dump
    );
  endproperty
  a_dump_held :
  assert property (p_dump_held);

  property p_one_pop;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        pop
    );
  endproperty
  a_one_pop :
  assert property (p_one_pop);

  property p_no_overwrite;
    @(posedge clk) disable iff (!rst_n) in_flight |-> !dump_valid;
  endproperty
  a_no_overwrite :
  assert property (p_no_overwrite);
`endif

endmodule
