// Ingress events for the event queue
//
// Window ends, gap runs and blanking runs each have a holding register, and the held event with the
// lowest type moves to the output register first, window before gap before blank streams 0 to 3.
// The output register keeps its event until the queue takes it and loads only while empty, so a
// taken event is followed by one idle cycle. An event waits until the queue takes it, in its holding
// register or in the output register, and a window end or run that starts while an event of its source
// waits is merged into that event.
module bk_fe_events
  import bk_pkg::*;
#(
    parameter type event_t = bk_event_t,
    localparam int unsigned SOURCES = 2 + NUM_STREAMS,
    localparam int unsigned STREAM_W = $clog2(NUM_STREAMS)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic   [SAMPLE_INDEX_W-1:0] index,
    input  logic                        gap_event_off,
    input  logic                        blank_event_off,
    input  logic                        window_valid,
    input  event_t                      window_event,
    input  logic                        gap_start,
    input  logic   [   NUM_STREAMS-1:0] blank_start,
    output logic                        event_valid,
    input  logic                        event_ready,
    output event_t                      event_out
);

  logic [SOURCES-1:0] arriving;
  event_t [SOURCES-1:0] arriving_event;
  logic [SOURCES-1:0] held;
  event_t [SOURCES-1:0] held_event;
  logic [SOURCES-1:0] take;
  logic [SOURCES-1:0] out_source;
  logic [SOURCES-1:0] waiting;
  logic out_load;
  event_t picked;

  // Arriving events, in output priority
  always_comb begin
    arriving = {
      blank_start & {NUM_STREAMS{!blank_event_off}}, gap_start && !gap_event_off, window_valid
    };
    arriving_event = '0;
    arriving_event[0] = window_event;
    arriving_event[1].kind = EV_FE_GAP;
    arriving_event[1].index = index;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      arriving_event[2+s].kind = EV_FE_BLANK;
      arriving_event[2+s].detail[STREAM_W-1:0] = STREAM_W'(s);
      arriving_event[2+s].index = index;
    end
  end

  // Output register
  // Only an empty output register loads, and the queue's ready just clears event_valid. The ready
  // comes late out of the queue's priority pick, and loading on it would put it on the enables of
  // every holding and output flop.
  assign out_load = !event_valid;

  always_comb begin
    take   = '0;
    picked = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (held[s]) begin
        take    = '0;
        take[s] = out_load;
        picked  = held_event[s];
      end
    end
  end

  // Waiting events per source
  // The output register's event still counts as waiting in the cycle the queue takes it, so a run
  // starting in that cycle merges too. This keeps the queue's ready off the holding flops.
  assign waiting = held | (out_source & {SOURCES{event_valid}});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held        <= '0;
      held_event  <= '0;
      event_valid <= 1'b0;
      event_out   <= '0;
      out_source  <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (arriving[s] && !waiting[s]) begin
          held[s]       <= 1'b1;
          held_event[s] <= arriving_event[s];
        end else if (take[s]) begin
          held[s] <= 1'b0;
        end
      end
      if (out_load) begin
        event_valid <= held != '0;
        event_out   <= picked;
        out_source  <= take;
      end else if (event_ready) begin
        event_valid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  property p_one_take;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        take
    );
  endproperty
  a_one_take :
  assert property (p_one_take);

  property p_valid_held;
    @(posedge clk) disable iff (!rst_n) event_valid && !event_ready |=> event_valid;
  endproperty
  a_valid_held :
  assert property (p_valid_held);

  property p_event_stable;
    @(posedge clk) disable iff (!rst_n) event_valid && !event_ready |=> $stable(
        event_out
    );
  endproperty
  a_event_stable :
  assert property (p_event_stable);

  property p_idle_after_take;
    @(posedge clk) disable iff (!rst_n) event_valid && event_ready |=> !event_valid;
  endproperty
  a_idle_after_take :
  assert property (p_idle_after_take);

  property p_take_into_empty;
    @(posedge clk) disable iff (!rst_n) take != '0 |-> !event_valid;
  endproperty
  a_take_into_empty :
  assert property (p_take_into_empty);

  property p_take_held;
    @(posedge clk) disable iff (!rst_n) (take & ~held) == '0;
  endproperty
  a_take_held :
  assert property (p_take_held);

  property p_one_waiting_per_source;
    @(posedge clk) disable iff (!rst_n) (held & out_source & {SOURCES{event_valid}}) == '0;
  endproperty
  a_one_waiting_per_source :
  assert property (p_one_waiting_per_source);

  property p_out_source_valid;
    @(posedge clk) disable iff (!rst_n) event_valid |-> $onehot(
        out_source
    );
  endproperty
  a_out_source_valid :
  assert property (p_out_source_valid);

  property p_out_source_kind;
    @(posedge clk) disable iff (!rst_n) event_valid && out_source[0] |-> event_out.kind == EV_FE_WINDOW;
  endproperty
  a_out_source_kind :
  assert property (p_out_source_kind);

  genvar g;
  for (g = 0; g < SOURCES; g++) begin : g_merge
    property p_merge_keeps_held;
      @(posedge clk) disable iff (!rst_n) held[g] |=> held[g] == !$past(
          take[g]
      ) && (!held[g] || $stable(
          held_event[g]
      ));
    endproperty
    a_merge_keeps_held :
    assert property (p_merge_keeps_held);

    property p_merge_into_output;
      @(posedge clk) disable iff (!rst_n) event_valid && out_source[g] |=> !held[g];
    endproperty
    a_merge_into_output :
    assert property (p_merge_into_output);

    property p_arrival_held;
      @(posedge clk) disable iff (!rst_n) arriving[g] && !waiting[g] |=> held[g] && held_event[g] == $past(
          arriving_event[g]
      );
    endproperty
    a_arrival_held :
    assert property (p_arrival_held);
  end
`endif

endmodule
