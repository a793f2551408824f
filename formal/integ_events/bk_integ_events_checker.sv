// Simulation form of the event queue proof, bound into bk_integ_events
module bk_integ_events_checker
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type event_t = bk_event_t
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic   [SAMPLE_INDEX_W-1:0] sample_index,
    input logic                        fe_underflow,
    input logic                        fe_overflow,
    input logic                        fe_valid,
    input logic                        fe_ready,
    input event_t                      fe_event,
    input logic                        corr_valid,
    input logic                        corr_ready,
    input event_t                      corr_event,
    input logic                        chain_valid,
    input logic                        chain_ready,
    input event_t                      chain_event,
    input logic                        acq_valid,
    input logic                        acq_ready,
    input event_t                      acq_event,
    input logic                        meas_valid,
    input logic                        meas_ready,
    input event_t                      meas_event,
    input logic                        dma_valid,
    input logic                        dma_ready,
    input event_t                      dma_event,
    input logic                        event_valid,
    input event_t                      event_head,
    input logic                        event_pop,
    input logic                        event_pushed,
    input logic                        event_dropped,
    input logic   [              31:0] drop_count
);

  localparam int unsigned DEPTH = CFG.event_depth;
  localparam int unsigned LEVEL_W = $clog2(DEPTH) + 1;
  localparam int unsigned SOURCES = 6;

  logic   [SOURCES-1:0] source_valid;
  logic   [SOURCES-1:0] source_ready;
  event_t [SOURCES-1:0] source_event;

  assign source_valid = {fe_valid, dma_valid, meas_valid, acq_valid, chain_valid, corr_valid};
  assign source_ready = {fe_ready, dma_ready, meas_ready, acq_ready, chain_ready, corr_ready};
  assign source_event = {fe_event, dma_event, meas_event, acq_event, chain_event, corr_event};

  // Front-end events as the specification holds them
  logic   underflow_held;
  logic   overflow_held;
  event_t underflow_event;
  event_t overflow_event;
  event_t underflow_next;
  event_t overflow_next;
  logic   overflow_lost;

  assign overflow_lost = fe_overflow && overflow_held && underflow_held;

  always_comb begin
    underflow_next = '0;
    underflow_next.kind = EV_FE_UNDERFLOW;
    underflow_next.index = sample_index;
    overflow_next = '0;
    overflow_next.kind = EV_FE_OVERFLOW;
    overflow_next.index = sample_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      underflow_held  <= 1'b0;
      overflow_held   <= 1'b0;
      underflow_event <= '0;
      overflow_event  <= '0;
    end else begin
      underflow_held <= fe_underflow;
      if (fe_underflow) begin
        underflow_event <= underflow_next;
      end
      if (fe_overflow && !overflow_lost) begin
        overflow_held  <= 1'b1;
        overflow_event <= overflow_next;
      end else if (!underflow_held) begin
        overflow_held <= 1'b0;
      end
    end
  end

  // Events accepted at a port and not yet queued, one per source
  logic   [SOURCES-1:0] accepted;
  logic   [SOURCES-1:0] waiting;
  event_t [SOURCES-1:0] waiting_event;
  logic   [SOURCES-1:0] candidate;
  event_t [SOURCES-1:0] candidate_event;
  logic   [SOURCES-1:0] chosen;

  assign accepted = source_valid & source_ready;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      candidate[s] = waiting[s] || accepted[s];
      candidate_event[s] = waiting[s] ? waiting_event[s] : source_event[s];
    end
  end

  // Front-end events first, then the lowest type, ties to the lower source
  logic   take;
  event_t taken;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      chosen[s] = candidate[s] && !underflow_held && !overflow_held;
      for (int other = 0; other < SOURCES; other++) begin
        if (candidate[other] && (candidate_event[other].kind < candidate_event[s].kind ||
            (candidate_event[other].kind == candidate_event[s].kind && other < s))) begin
          chosen[s] = 1'b0;
        end
      end
    end
    take  = 1'b1;
    taken = '0;
    if (underflow_held) begin
      taken = underflow_event;
    end else if (overflow_held) begin
      taken = overflow_event;
    end else begin
      take = candidate != '0;
      for (int s = 0; s < SOURCES; s++) begin
        if (chosen[s]) begin
          taken = candidate_event[s];
        end
      end
    end
  end

  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting       <= '0;
      waiting_event <= '0;
      settled       <= 1'b0;
    end else begin
      waiting <= candidate & ~chosen;
      settled <= 1'b1;
      for (int s = 0; s < SOURCES; s++) begin
        if (accepted[s] && !chosen[s]) begin
          waiting_event[s] <= source_event[s];
        end
      end
    end
  end

  // Books, with every queued event in order
  logic [LEVEL_W-1:0] occupancy;
  logic pop_accept;
  logic [31:0] offered;
  logic [31:0] pushed;
  logic [31:0] pops_checked;
  event_t expected[DEPTH];
  logic [LEVEL_W-2:0] expected_head;
  logic [LEVEL_W-2:0] expected_tail;

  assign pop_accept = event_pop && event_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy     <= '0;
      offered       <= '0;
      pushed        <= '0;
      pops_checked  <= '0;
      expected_head <= '0;
      expected_tail <= '0;
    end else begin
      occupancy <= occupancy + LEVEL_W'(event_pushed) - LEVEL_W'(pop_accept);
      offered <= offered + 32'(fe_underflow) + 32'(fe_overflow) + 32'($countones(accepted));
      pushed <= pushed + 32'(event_pushed);
      pops_checked <= pops_checked + 32'(pop_accept);
      if (event_pushed) begin
        expected_tail <= expected_tail + 1'b1;
      end
      if (pop_accept) begin
        expected_head <= expected_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (event_pushed) begin
      expected[expected_tail] <= taken;
    end
  end

  // Sources hold their event until it is accepted, and use the types of the specification
  for (genvar s = 0; s < SOURCES; s++) begin : g_source_rules
    m_source_held :
    assume property (@(posedge clk) disable iff (!rst_n)
        source_valid[s] && !source_ready[s] |=> source_valid[s] && $stable(
        source_event[s]
    ));

    m_source_kind :
    assume property (@(posedge clk) disable iff (!rst_n)
        source_valid[s] |-> source_event[s].kind > EV_FE_OVERFLOW);
  end

  // Each accepted event is popped once, in order, with its contents
  a_head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid |-> event_head == expected[expected_head]);

  // The head is valid whenever the queue holds an entry
  a_valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid == (occupancy != '0));

  a_occupancy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= LEVEL_W'(DEPTH));

  // A taken event is queued, or dropped when the queue was full at the start of the cycle
  a_push_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_pushed == (take && occupancy != LEVEL_W'(DEPTH)));

  a_drop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_dropped == ((take && occupancy == LEVEL_W'(DEPTH)) || overflow_lost));

  // Nothing is lost silently: offered = pushed + dropped + still held
  a_offered_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
      offered == pushed + drop_count + 32'(underflow_held) + 32'(overflow_held) +
      32'($countones(
      waiting
  )));

  // A ready is high exactly while its source has no event waiting, from the second cycle after reset
  a_ready_while_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (source_ready & waiting) == '0 && (!settled || source_ready == ~waiting));

endmodule
