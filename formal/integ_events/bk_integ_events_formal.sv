// Formal harness of the integrity manager's event queue at a depth of 4
module bk_integ_events_formal
  import bk_pkg::*;
#(
    localparam int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH) + 1,
    localparam int unsigned SOURCES = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [SAMPLE_INDEX_W-1:0] sample_index,
    input logic                      fe_underflow,
    input logic                      fe_overflow,

    input logic           [SOURCES-1:0]      source_valid,
    input bk_event_type_e [SOURCES-1:0]      source_kind,
    input logic           [SOURCES-1:0][1:0] source_slot,
    input logic           [SOURCES-1:0][1:0] source_detail,
    input logic           [SOURCES-1:0][1:0] source_index,

    input logic event_pop,
    input logic pick
);

  typedef struct packed {
    bk_event_type_e kind;
    logic [1:0] slot;
    logic [1:0] detail;
    logic [1:0] index;
  } event_t;

  localparam bk_cfg_t CFG = '{
      lanes: 4,
      slots_per_lane: 4,
      frame_cycles: 16,
      num_pe: 16,
      event_depth: DEPTH,
      job_depth: 8
  };

  event_t [SOURCES-1:0] source_event;
  logic [SOURCES-1:0] source_ready;
  logic event_valid;
  event_t event_head;
  logic event_pushed;
  logic event_dropped;
  logic late_valid;
  logic [SLOT_W-1:0] late_slot;
  logic [31:0] drop_count;

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    assign source_event[s] = '{
            kind: source_kind[s],
            slot: source_slot[s],
            detail: source_detail[s],
            index: source_index[s]
        };
  end

  bk_integ_events #(
      .CFG    (CFG),
      .event_t(event_t)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample_index (sample_index),
      .fe_underflow (fe_underflow),
      .fe_overflow  (fe_overflow),
      .fe_valid     (source_valid[5]),
      .fe_ready     (source_ready[5]),
      .fe_event     (source_event[5]),
      .corr_valid   (source_valid[0]),
      .corr_ready   (source_ready[0]),
      .corr_event   (source_event[0]),
      .chain_valid  (source_valid[1]),
      .chain_ready  (source_ready[1]),
      .chain_event  (source_event[1]),
      .acq_valid    (source_valid[2]),
      .acq_ready    (source_ready[2]),
      .acq_event    (source_event[2]),
      .meas_valid   (source_valid[3]),
      .meas_ready   (source_ready[3]),
      .meas_event   (source_event[3]),
      .dma_valid    (source_valid[4]),
      .dma_ready    (source_ready[4]),
      .dma_event    (source_event[4]),
      .event_valid  (event_valid),
      .event_head   (event_head),
      .event_pop    (event_pop),
      .event_pushed (event_pushed),
      .event_dropped(event_dropped),
      .late_valid   (late_valid),
      .late_slot    (late_slot),
      .drop_count   (drop_count)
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

  // Sources hold their event until it is taken. Every handshake source may carry any type above the
  // two front-end pulses, which covers the types the specification gives each of them.
  logic   [SOURCES-1:0] held_before;
  event_t [SOURCES-1:0] event_before;

  always_ff @(posedge clk) begin
    held_before  <= source_valid & ~source_ready & {SOURCES{rst_n}};
    event_before <= source_event;
  end

  for (genvar s = 0; s < SOURCES; s++) begin : g_source_rules
    always_comb begin
      if (started && rst_n && held_before[s]) begin
        assume (source_valid[s] && source_event[s] == event_before[s]);
      end
      assume (source_event[s].kind > EV_FE_OVERFLOW && source_event[s].kind <= EV_RING_DROP);
    end
  end

  // Front-end events as the specification holds them
  logic   underflow_held;
  logic   overflow_held;
  event_t underflow_event;
  event_t overflow_event;
  logic   overflow_lost;

  assign overflow_lost = fe_overflow && overflow_held && underflow_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      underflow_held  <= 1'b0;
      overflow_held   <= 1'b0;
      underflow_event <= '0;
      overflow_event  <= '0;
    end else begin
      underflow_held <= fe_underflow;
      if (fe_underflow) begin
        underflow_event <= '{
            kind: EV_FE_UNDERFLOW,
            slot: '0,
            detail: '0,
            index: sample_index[1:0]
        };
      end
      if (fe_overflow && !overflow_lost) begin
        overflow_held  <= 1'b1;
        overflow_event <= '{kind: EV_FE_OVERFLOW, slot: '0, detail: '0, index: sample_index[1:0]};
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

  // Books
  logic [LEVEL_W-1:0] occupancy;
  logic pop_accept;
  logic [COUNT_W-1:0] offered;
  logic [COUNT_W-1:0] pushed;
  logic full_drop_seen;

  assign pop_accept = event_pop && event_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy      <= '0;
      offered        <= '0;
      pushed         <= '0;
      full_drop_seen <= 1'b0;
    end else begin
      if (take && occupancy == LEVEL_W'(DEPTH)) begin
        full_drop_seen <= 1'b1;
      end
      occupancy <= occupancy + LEVEL_W'(event_pushed) - LEVEL_W'(pop_accept);
      offered <= offered + COUNT_W'(fe_underflow) + COUNT_W'(fe_overflow) + COUNT_W'($countones(
          accepted
      ));
      pushed <= pushed + COUNT_W'(event_pushed);
    end
  end

  // Followed event
  logic tracked;
  logic tracked_popped;
  event_t tracked_event;
  logic [LEVEL_W-1:0] ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked        <= 1'b0;
      tracked_popped <= 1'b0;
      tracked_event  <= '0;
      ahead          <= '0;
    end else if (!tracked) begin
      if (event_pushed && pick) begin
        tracked       <= 1'b1;
        tracked_event <= taken;
        ahead         <= occupancy - LEVEL_W'(pop_accept);
      end
    end else if (pop_accept) begin
      if (ahead == '0) begin
        tracked_popped <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // Each accepted event is popped once, in order, with its contents
  a_head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tracked && !tracked_popped && ahead == '0 && event_valid) || event_head == tracked_event);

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
      offered == pushed + drop_count[COUNT_W-1:0] + COUNT_W'(underflow_held) +
      COUNT_W'(overflow_held) + COUNT_W'($countones(
      waiting
  )));

  // A ready is high exactly while its source has no event waiting, from the second cycle after reset
  a_ready_while_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (source_ready & waiting) == '0 && (!settled || source_ready == ~waiting));

  // Induction lemmas: the queue's skid entries hold exactly the events the reference holds
  a_skid_is_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) dut.skid_full == waiting);

  for (genvar s = 0; s < SOURCES; s++) begin : g_skid_lemmas
    a_skid_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        !waiting[s] || dut.skid_event[s] == waiting_event[s]);

    a_waiting_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        !waiting[s] || waiting_event[s].kind > EV_FE_OVERFLOW);
  end

  // Induction lemmas: the ready registers, the front-end registers and the queue's level
  a_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled ? dut.port_ready == ~dut.skid_full : dut.port_ready == '0 && dut.skid_full == '0);

  a_underflow_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      dut.underflow_held == underflow_held &&
      (!underflow_held || dut.underflow_event == underflow_event &&
      underflow_event.kind == EV_FE_UNDERFLOW));

  a_overflow_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      dut.overflow_held == overflow_held &&
      (!overflow_held || dut.overflow_event == overflow_event &&
      overflow_event.kind == EV_FE_OVERFLOW));

  a_level_is_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) dut.level == occupancy);

  // Induction lemmas: the queue's storage in order, oldest first, and where the followed event is
  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic tracked_live;
  logic [LEVEL_W-1:0] ahead_of_ram;
  logic [PTR_W-1:0] tracked_addr;

  assign tracked_live = tracked && !tracked_popped;
  assign ahead_of_ram = LEVEL_W'(dut.out_count) + LEVEL_W'(dut.read_inflight);
  assign tracked_addr = dut.read_ptr + PTR_W'(ahead - ahead_of_ram);

  a_storage_accounts :
  assert property (@(posedge clk) disable iff (!rst_n)
      dut.ram_count <= LEVEL_W'(DEPTH) && ahead_of_ram <= LEVEL_W'(2) &&
      dut.level == dut.ram_count + ahead_of_ram &&
      dut.write_ptr == dut.read_ptr + PTR_W'(dut.ram_count));

  a_tracked_held :
  assert property (@(posedge clk) disable iff (!rst_n) !tracked_live || ahead < occupancy);

  a_tracked_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tracked_live && ahead < LEVEL_W'(dut.out_count)) ||
      dut.out_entry[ahead[0]] == tracked_event);

  a_tracked_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tracked_live && dut.read_inflight && ahead == LEVEL_W'(dut.out_count)) ||
      dut.ram_rdata == tracked_event);

  for (genvar a = 0; a < DEPTH; a++) begin : g_ram_lemmas
    event_t ram_word;

    assign ram_word = dut.u_queue_ram.g_flops.mem[a];

    a_tracked_in_ram :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(tracked_live && ahead >= ahead_of_ram && tracked_addr == PTR_W'(a)) ||
        ram_word == tracked_event);
  end

  // Reachability
  c_tracked_popped_after_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      tracked && pop_accept && ahead == '0 && full_drop_seen);

  c_overflow_lost :
  cover property (@(posedge clk) disable iff (!rst_n) overflow_lost && occupancy == '0);

endmodule
