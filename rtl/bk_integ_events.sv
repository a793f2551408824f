// Event queue: eight sources, fixed priority by type, 64 entries in a RAM with two output registers
//
// Every handshake source has one skid entry, and its ready is a register that is high while that
// entry is empty. Each cycle the arbiter looks at every skid entry, the offer of every source whose
// ready is high, and the two front-end pulse registers, and takes the one with the lowest type
// number, ties going to the lower source. An offer that is not taken waits in its skid entry, so
// events enter the queue in the same cycles as with a combinational ready. A taken event is queued
// unless the queue was full at the start of the cycle, in which case it is dropped and counted. The
// two output registers are kept filled from the RAM, so the head entry is valid in every cycle the
// queue holds one, including the cycle after a pop.
module bk_integ_events
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_PRODUCT,
    parameter type event_t = bk_event_t
) (
    input logic clk,
    input logic rst_n,

    input  logic   [SAMPLE_INDEX_W-1:0] sample_index,
    input  logic                        fe_underflow,
    input  logic                        fe_overflow,
    input  logic                        fe_valid,
    output logic                        fe_ready,
    input  event_t                      fe_event,

    input  logic   corr_valid,
    output logic   corr_ready,
    input  event_t corr_event,
    input  logic   chain_valid,
    output logic   chain_ready,
    input  event_t chain_event,
    input  logic   acq_valid,
    output logic   acq_ready,
    input  event_t acq_event,
    input  logic   meas_valid,
    output logic   meas_ready,
    input  event_t meas_event,
    input  logic   dma_valid,
    output logic   dma_ready,
    input  event_t dma_event,

    output logic   event_valid,
    output event_t event_head,
    input  logic   event_pop,
    output logic   event_pushed,
    output logic   event_dropped,

    output logic              late_valid,
    output logic [SLOT_W-1:0] late_slot,

    output logic [31:0] drop_count
);

  localparam int unsigned DEPTH = CFG.event_depth;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = PTR_W + 1;
  localparam int unsigned SOURCES = 8;
  localparam int unsigned PORTS = 6;
  localparam int unsigned FIRST_PORT = 2;

  // Front-end pulses wait in holding registers
  logic underflow_held;
  logic overflow_held;
  event_t underflow_event;
  event_t overflow_event;
  logic underflow_lost;
  logic overflow_lost;

  logic [SOURCES-1:0] held;
  event_t [SOURCES-1:0] source_event;
  logic [SOURCES-1:0] grant;
  logic take;
  event_t taken;

  // Skid entries of the handshake sources, in source order from corr to fe
  logic [PORTS-1:0] port_valid;
  event_t [PORTS-1:0] port_event;
  logic [PORTS-1:0] port_ready;
  logic [PORTS-1:0] port_offer;
  logic [PORTS-1:0] skid_full;
  event_t [PORTS-1:0] skid_event;
  logic [PORTS-1:0] candidate_valid;
  event_t [PORTS-1:0] candidate_event;
  logic [PORTS-1:0] skid_full_next;

  assign port_valid = {fe_valid, dma_valid, meas_valid, acq_valid, chain_valid, corr_valid};
  assign port_event = {fe_event, dma_event, meas_event, acq_event, chain_event, corr_event};
  assign port_offer = port_valid & port_ready;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      candidate_valid[p] = skid_full[p] || port_offer[p];
      candidate_event[p] = skid_full[p] ? skid_event[p] : port_event[p];
    end
  end

  assign held = {candidate_valid, overflow_held, underflow_held};
  assign source_event = {candidate_event, overflow_event, underflow_event};

  // Lowest type wins, then the lower source. Every pair of sources is compared at once rather
  // than in a chain, to keep the inputs' path to the queue and the ready registers short.
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      logic wins;
      wins = held[s];
      for (int t = 0; t < SOURCES; t++) begin
        if (t < s) begin
          wins = wins && (!held[t] || source_event[s].kind < source_event[t].kind);
        end else if (t > s) begin
          wins = wins && (!held[t] || source_event[s].kind <= source_event[t].kind);
        end
      end
      grant[s] = wins && rst_n;
    end
    take  = held != '0 && rst_n;
    taken = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) begin
        taken = event_t'(taken | source_event[s]);
      end
    end
  end

  // Skid registers
  // The ready registers come up low from reset and rise one cycle later, so no offer is accepted
  // while the queue is in reset.
  assign skid_full_next = candidate_valid & ~grant[SOURCES-1:FIRST_PORT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_full  <= '0;
      skid_event <= '0;
      port_ready <= '0;
    end else begin
      skid_full  <= skid_full_next;
      port_ready <= ~skid_full_next;
      for (int p = 0; p < PORTS; p++) begin
        if (port_offer[p] && !grant[FIRST_PORT+p]) begin
          skid_event[p] <= port_event[p];
        end
      end
    end
  end

  assign corr_ready  = port_ready[0];
  assign chain_ready = port_ready[1];
  assign acq_ready   = port_ready[2];
  assign meas_ready  = port_ready[3];
  assign dma_ready   = port_ready[4];
  assign fe_ready    = port_ready[5];

  assign underflow_lost = fe_underflow && underflow_held && !grant[0];
  assign overflow_lost = fe_overflow && overflow_held && !grant[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      underflow_held  <= 1'b0;
      overflow_held   <= 1'b0;
      underflow_event <= '0;
      overflow_event  <= '0;
    end else begin
      if (fe_underflow && (!underflow_held || grant[0])) begin
        underflow_held        <= 1'b1;
        underflow_event       <= '0;
        underflow_event.kind  <= EV_FE_UNDERFLOW;
        underflow_event.index <= sample_index;
      end else if (grant[0]) begin
        underflow_held <= 1'b0;
      end
      if (fe_overflow && (!overflow_held || grant[1])) begin
        overflow_held        <= 1'b1;
        overflow_event       <= '0;
        overflow_event.kind  <= EV_FE_OVERFLOW;
        overflow_event.index <= sample_index;
      end else if (grant[1]) begin
        overflow_held <= 1'b0;
      end
    end
  end

  // Per-slot late counts follow every late-update event that leaves the correlator
  assign late_valid = grant[FIRST_PORT] && candidate_event[0].kind == EV_LATE_UPDATE;
  assign late_slot  = candidate_event[0].slot;

  // Queue storage
  logic [LEVEL_W-1:0] level;
  logic [LEVEL_W-1:0] ram_count;
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic read_inflight;
  event_t [1:0] out_entry;
  logic [1:0] out_count;
  logic push;
  logic pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  event_t ram_rdata;

  assign push = take && level != LEVEL_W'(DEPTH);
  assign pop = event_pop && out_count != '0;
  // A push may skip the RAM behind a read in flight, because the read data lands first. Sending it
  // to the RAM instead would leave the head empty for a cycle under back-to-back pops.
  assign bypass = push && ram_count == '0 &&
      ({1'b0, out_count} - 3'(pop) + 3'(read_inflight)) < 3'd2;
  assign ram_write = push && !bypass;

  // Refill the output registers from the RAM, counting a read still in flight. Reset gates the
  // read for the same reason as the grant: flops are random before the first clock edge.
  assign ram_read = rst_n && ram_count != '0 &&
      ({1'b0, out_count} - 3'(pop) + 3'(read_inflight)) < 3'd2;

  bk_ram_1r1w #(
      .WIDTH($bits(event_t)),
      .DEPTH(DEPTH)
  ) u_queue_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (ram_read),
      .raddr(read_ptr),
      .rdata(ram_rdata),
      .we   (ram_write),
      .waddr(write_ptr),
      .wdata(taken)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level         <= '0;
      ram_count     <= '0;
      write_ptr     <= '0;
      read_ptr      <= '0;
      read_inflight <= 1'b0;
      out_entry     <= '0;
      out_count     <= '0;
      event_valid   <= 1'b0;
    end else begin
      logic   [1:0] count_now;
      event_t [1:0] entries_now;
      level <= level + LEVEL_W'(push) - LEVEL_W'(pop);
      ram_count <= ram_count + LEVEL_W'(ram_write) - LEVEL_W'(ram_read);
      if (ram_write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (ram_read) begin
        read_ptr <= read_ptr + 1'b1;
      end
      read_inflight <= ram_read;

      // Oldest first: what stays after the pop, then the RAM data, then a bypassed push
      count_now   = out_count;
      entries_now = out_entry;
      if (pop) begin
        entries_now[0] = entries_now[1];
        count_now = count_now - 2'd1;
      end
      if (read_inflight) begin
        entries_now[count_now[0]] = ram_rdata;
        count_now = count_now + 2'd1;
      end
      if (bypass) begin
        entries_now[count_now[0]] = taken;
        count_now = count_now + 2'd1;
      end
      out_entry   <= entries_now;
      out_count   <= count_now;
      event_valid <= count_now != '0;
    end
  end

  assign event_head = out_entry[0];
  assign event_pushed = push;
  assign event_dropped = (take && !push) || underflow_lost || overflow_lost;

  // Drop count
  // The sums are formed from the count alone, and the late take and push only pick one. Built as
  // one add, the carry-in from the source arbitration missed the clock in the whole design.
  logic [ 1:0] drop_step;
  (* keep *)logic [31:0] drop_plus_one;
  (* keep *)logic [31:0] drop_plus_two;
  (* keep *)logic [31:0] drop_plus_three;

  assign drop_step = 2'(take && !push) + 2'(underflow_lost) + 2'(overflow_lost);
  assign drop_plus_one = drop_count + 32'd1;
  assign drop_plus_two = drop_count + 32'd2;
  assign drop_plus_three = drop_count + 32'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count <= '0;
    end else begin
      case (drop_step)
        2'd1: drop_count <= drop_plus_one;
        2'd2: drop_count <= drop_plus_two;
        2'd3: drop_count <= drop_plus_three;
        default: ;
      endcase
    end
  end

`ifndef SYNTHESIS
  // Nothing is lost silently: every taken event is queued or counted
  property p_taken_queued_or_counted;
    @(posedge clk) disable iff (!rst_n) take |-> push || event_dropped;
  endproperty
  a_taken_queued_or_counted :
  assert property (p_taken_queued_or_counted);

  a_drop_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n) drop_count == $past(
      drop_count + 32'(drop_step)
  ));

  property p_level_bounded;
    @(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH);
  endproperty
  a_level_bounded :
  assert property (p_level_bounded);

  property p_level_accounts;
    @(posedge clk) disable iff (!rst_n) level == ram_count + LEVEL_W'(read_inflight) + LEVEL_W'(
        out_count);
  endproperty
  a_level_accounts :
  assert property (p_level_accounts);

  property p_one_grant;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        grant
    );
  endproperty
  a_one_grant :
  assert property (p_one_grant);

  for (genvar s = 2; s < SOURCES; s++) begin : g_source_checks
    property p_source_held;
      @(posedge clk) disable iff (!rst_n) held[s] && !grant[s] |=> held[s] && $stable(
          source_event[s]
      );
    endproperty
    a_source_held :
    assert property (p_source_held);
  end

  // A ready source has nothing waiting in its skid entry
  property p_ready_only_empty;
    @(posedge clk) disable iff (!rst_n) (port_ready & skid_full) == '0;
  endproperty
  a_ready_only_empty :
  assert property (p_ready_only_empty);

  property p_valid_when_held;
    @(posedge clk) disable iff (!rst_n) event_valid == (level != '0);
  endproperty
  a_valid_when_held :
  assert property (p_valid_when_held);

  property p_valid_register;
    @(posedge clk) disable iff (!rst_n) event_valid == (out_count != '0);
  endproperty
  a_valid_register :
  assert property (p_valid_register);

  property p_pop_only_valid;
    @(posedge clk) disable iff (!rst_n) pop |-> event_valid;
  endproperty
  a_pop_only_valid :
  assert property (p_pop_only_valid);
`endif

endmodule
