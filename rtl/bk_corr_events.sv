// Event sources of the lanes: one holding register each, offered by type and then by lane
module bk_corr_events
  import bk_pkg::*;
  import bk_corr_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter type event_t = bk_event_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic   [  LANES-1:0]                     overrun,
    input  logic   [  LANES-1:0][        SLOT_W-1:0] overrun_slot,
    input  logic   [  LANES-1:0][SAMPLE_INDEX_W-1:0] overrun_index,
    input  logic   [  LANES-1:0]                     late,
    input  logic   [  LANES-1:0][        SLOT_W-1:0] late_slot,
    input  logic   [  LANES-1:0][ LATE_DETAIL_W-1:0] late_samples,
    input  logic   [  LANES-1:0][SAMPLE_INDEX_W-1:0] late_index,
    input  logic   [  LANES-1:0]                     visit_parity,
    input  logic   [  LANES-1:0][        SLOT_W-1:0] visit_parity_slot,
    input  logic   [  LANES-1:0]                     visit_parity_shadow,
    input  logic   [  LANES-1:0][SAMPLE_INDEX_W-1:0] visit_parity_index,
    input  logic   [  LANES-1:0]                     commit_parity,
    input  logic   [  LANES-1:0][        SLOT_W-1:0] commit_parity_slot,
    input  logic   [  LANES-1:0][SAMPLE_INDEX_W-1:0] commit_parity_index,
    input  logic   [  LANES-1:0]                     code_error,
    input  logic   [  LANES-1:0][        SLOT_W-1:0] code_error_slot,
    input  logic   [  LANES-1:0][   CODE_ADDR_W-1:0] code_error_word,
    input  logic   [  LANES-1:0][SAMPLE_INDEX_W-1:0] code_error_index,
    output logic                                     event_valid,
    input  logic                                     event_ready,
    output event_t                                   event_out,
    output logic   [COUNT_W-1:0]                     drop_count
);

  localparam int unsigned SOURCES = 5 * LANES;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned DROP_STEP_W = $clog2(SOURCES + 1);

  // Sources in offer order: overruns, late updates, state parity (visit then commit), code parity
  logic   [SOURCES-1:0] arrive;
  event_t [SOURCES-1:0] arriving;

  always_comb begin
    arriving = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      arrive[l] = overrun[l];
      arriving[l].kind = EV_DUMP_OVERRUN;
      arriving[l].slot = overrun_slot[l];
      arriving[l].detail = EVENT_DETAIL_W'(l);
      arriving[l].index = overrun_index[l];

      arrive[LANES+l] = late[l];
      arriving[LANES+l].kind = EV_LATE_UPDATE;
      arriving[LANES+l].slot = late_slot[l];
      arriving[LANES+l].detail = EVENT_DETAIL_W'(late_samples[l]);
      arriving[LANES+l].index = late_index[l];

      arrive[2*LANES+2*l] = visit_parity[l];
      arriving[2*LANES+2*l].kind = EV_STATE_PARITY;
      arriving[2*LANES+2*l].slot = visit_parity_slot[l];
      arriving[2*LANES+2*l].detail = EVENT_DETAIL_W'(visit_parity_shadow[l]);
      arriving[2*LANES+2*l].index = visit_parity_index[l];

      arrive[2*LANES+2*l+1] = commit_parity[l];
      arriving[2*LANES+2*l+1].kind = EV_STATE_PARITY;
      arriving[2*LANES+2*l+1].slot = commit_parity_slot[l];
      arriving[2*LANES+2*l+1].detail = EVENT_DETAIL_W'(1);
      arriving[2*LANES+2*l+1].index = commit_parity_index[l];

      arrive[4*LANES+l] = code_error[l];
      arriving[4*LANES+l].kind = EV_CODE_PARITY;
      arriving[4*LANES+l].slot = code_error_slot[l];
      arriving[4*LANES+l].detail = EVENT_DETAIL_W'({LANE_W'(l), code_error_word[l]});
      arriving[4*LANES+l].index = code_error_index[l];
    end
  end

  logic [SOURCES-1:0] held;
  event_t [SOURCES-1:0] held_event;
  logic found;
  logic [SOURCE_W-1:0] chosen;
  logic load;
  logic offered;
  logic offered_next;
  logic [DROP_STEP_W-1:0] drops;
  logic [DROP_STEP_W-1:0] drop_step;

  always_comb begin
    found  = 1'b0;
    chosen = '0;
    for (int unsigned i = 0; i < SOURCES; i++) begin
      if (!found && held[i]) begin
        found  = 1'b1;
        chosen = SOURCE_W'(i);
      end
    end
  end

  // The output register takes the first held event whenever it is empty or being taken
  assign load = found && (!offered || event_ready);
  assign offered_next = load || (offered && !event_ready);

  always_comb begin
    drops = '0;
    for (int unsigned i = 0; i < SOURCES; i++) begin
      if (arrive[i] && held[i] && !(load && chosen == SOURCE_W'(i))) begin
        drops = drops + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      held_event <= '0;
      drop_count <= '0;
      drop_step <= '0;
      offered <= 1'b0;
    end else begin
      drop_step <= drops;
      drop_count <= drop_count + COUNT_W'(drop_step);
      offered <= offered_next;
      for (int unsigned i = 0; i < SOURCES; i++) begin
        if (load && chosen == SOURCE_W'(i)) begin
          held[i] <= 1'b0;
        end
        if (arrive[i] && (!held[i] || (load && chosen == SOURCE_W'(i)))) begin
          held[i] <= 1'b1;
          held_event[i] <= arriving[i];
        end
      end
    end
  end

  // The valid port is a copy of offered in a flop without a reset, which is faster. The copy loads low
  // while the unit is in reset and the port is masked by the reset, so it falls as the reset asserts.
  logic valid_copy;

  always_ff @(posedge clk) begin
    valid_copy <= rst_n && offered_next;
  end

  assign event_valid = valid_copy && rst_n;

  // The output event has no reset, because a flop with one is too slow for the port. The queue
  // reads it only while event_valid is high.
  always_ff @(posedge clk) begin
    if (load) begin
      for (int unsigned i = 0; i < SOURCES; i++) begin
        if (chosen == SOURCE_W'(i)) begin
          event_out <= held_event[i];
        end
      end
    end
  end

`ifndef SYNTHESIS
  property p_valid_copy;
    @(posedge clk) disable iff (!rst_n) event_valid == offered;
  endproperty
  a_valid_copy :
  assert property (p_valid_copy);

  property p_event_held;
    @(posedge clk) disable iff (!rst_n) event_valid && !event_ready |=> event_valid && $stable(
        event_out
    );
  endproperty
  a_event_held :
  assert property (p_event_held);
`endif

endmodule
