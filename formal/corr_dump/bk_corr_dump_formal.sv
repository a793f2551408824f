// Formal harness of the correlator's lane dump FIFOs and their round-robin arbiter
module bk_corr_dump_formal #(
    localparam int unsigned LANES   = 4,
    localparam int unsigned DEPTH   = 3,
    localparam int unsigned LANE_W  = 2,
    localparam int unsigned TAG_W   = 2,
    localparam int unsigned COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [ LANES-1:0]            push,
    input logic [ LANES-1:0][TAG_W-1:0] push_tag,
    input logic                         dump_ready,
    input logic                         pick,
    input logic [LANE_W-1:0]            pick_lane
);

  typedef struct packed {
    logic [LANE_W-1:0] lane;
    logic [TAG_W-1:0]  tag;
  } dump_t;

  dump_t [LANES-1:0] push_data;
  logic [LANES-1:0] full;
  logic [LANES-1:0] not_empty;
  logic [LANES-1:0] pop;
  dump_t [LANES-1:0] pop_data;
  logic dump_valid;
  dump_t dump;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign push_data[l] = '{lane: LANE_W'(l), tag: push_tag[l]};

    bk_corr_dump_fifo #(
        .DEPTH (DEPTH),
        .dump_t(dump_t)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push[l]),
        .push_data(push_data[l]),
        .full     (full[l]),
        .not_empty(not_empty[l]),
        .pop      (pop[l]),
        .pop_data (pop_data[l])
    );
  end

  bk_corr_dump_arb #(
      .LANES (LANES),
      .dump_t(dump_t)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .not_empty (not_empty),
      .pop       (pop),
      .pop_data  (pop_data),
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .dump      (dump)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Books per lane: entries in the FIFO, and dumps accepted but not yet delivered
  logic [LANES-1:0] accept;
  logic [LANES-1:0] deliver;
  logic [LANES-1:0][COUNT_W-1:0] held;
  logic [LANES-1:0][COUNT_W-1:0] owed;
  logic [LANES-1:0] popped_before;
  logic [LANES-1:0] passed_most;
  logic output_stalled;

  assign output_stalled = dump_valid && !dump_ready;

  for (genvar l = 0; l < LANES; l++) begin : g_books
    assign accept[l]  = push[l] && !full[l];
    assign deliver[l] = dump_valid && dump_ready && dump.lane == LANE_W'(l);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held[l]          <= '0;
        owed[l]          <= '0;
        popped_before[l] <= 1'b0;
      end else begin
        held[l]          <= held[l] + COUNT_W'(accept[l]) - COUNT_W'(pop[l]);
        owed[l]          <= owed[l] + COUNT_W'(accept[l]) - COUNT_W'(deliver[l]);
        popped_before[l] <= pop[l];
      end
    end

    // Round-robin service: a waiting lane sees at most LANES - 1 other pops, and waits at most
    // 2 x LANES - 1 cycles in which the output is not held back
    logic [COUNT_W-1:0] passed_over;
    logic [3:0] waited;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_over <= '0;
        waited      <= '0;
      end else if (!not_empty[l] || pop[l]) begin
        passed_over <= '0;
        waited      <= '0;
      end else begin
        passed_over <= passed_over + COUNT_W'(pop != '0);
        waited      <= waited + 4'(!output_stalled);
      end
    end

    // FIFO flags follow what it holds
    a_full_exact :
    assert property (@(posedge clk) disable iff (!rst_n) full[l] == (held[l] == COUNT_W'(DEPTH)));

    a_not_empty_exact :
    assert property (@(posedge clk) disable iff (!rst_n) not_empty[l] == (held[l] != '0));

    a_no_pop_of_empty :
    assert property (@(posedge clk) disable iff (!rst_n) !pop[l] || held[l] != '0);

    // Nothing appears at the output that its lane did not accept
    a_no_extra_delivery :
    assert property (@(posedge clk) disable iff (!rst_n) !deliver[l] || owed[l] != '0);

    // A popped dump is in flight for a cycle and then waits in the output register
    a_owed_accounted :
    assert property (@(posedge clk) disable iff (!rst_n)
        owed[l] == held[l] + COUNT_W'(popped_before[l]) +
        COUNT_W'(dump_valid && dump.lane == LANE_W'(l)));

    assign passed_most[l] = passed_over == COUNT_W'(LANES - 1);

    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) passed_over <= COUNT_W'(LANES - 1));

    a_served_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) waited <= 4'(2 * LANES - 1));
  end

  // Followed dump
  logic tracked;
  logic tracked_delivered;
  dump_t tracked_dump;
  logic [COUNT_W-1:0] ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked           <= 1'b0;
      tracked_delivered <= 1'b0;
      tracked_dump      <= '0;
      ahead             <= '0;
    end else if (!tracked) begin
      if (pick && accept[pick_lane]) begin
        tracked      <= 1'b1;
        tracked_dump <= push_data[pick_lane];
        ahead        <= owed[pick_lane] - COUNT_W'(deliver[pick_lane]);
      end
    end else if (deliver[tracked_dump.lane]) begin
      if (ahead == '0) begin
        tracked_delivered <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // Per-lane order with nothing lost or duplicated
  a_delivered_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tracked && !tracked_delivered && ahead == '0 && deliver[tracked_dump.lane]) ||
      dump == tracked_dump);

  // The output holds its dump until taken
  logic  stalled_before;
  dump_t dump_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_before <= 1'b0;
      dump_before    <= '0;
    end else begin
      stalled_before <= output_stalled;
      dump_before    <= dump;
    end
  end

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stalled_before || (dump_valid && dump == dump_before));

  // Reachability
  c_tracked_after_all_lanes :
  cover property (@(posedge clk) disable iff (!rst_n)
      tracked && ahead == '0 && deliver[tracked_dump.lane] && full == '1);

  c_lane_passed_over_three_times :
  cover property (@(posedge clk) disable iff (!rst_n) passed_most[3] && pop[3]);

endmodule
