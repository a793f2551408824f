// Test plan cover points of the event queue: every event kind leaves it, and a drop
module bk_cover_integ_events
  import bk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic event_valid,
    input logic event_pop,
    input bk_event_type_e event_kind,
    input logic event_dropped
);

  function automatic logic leaves(input bk_event_type_e kind);
    return event_valid && event_pop && event_kind == kind;
  endfunction

  c_fe_underflow :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_FE_UNDERFLOW));

  c_fe_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_FE_OVERFLOW));

  c_fe_window :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_FE_WINDOW));

  c_dump_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_DUMP_OVERRUN));

  c_late_update :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_LATE_UPDATE));

  c_slip :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_SLIP));

  c_state :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_STATE));

  c_state_parity :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_STATE_PARITY));

  c_code_parity :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_CODE_PARITY));

  c_handoff :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_HANDOFF));

  c_handoff_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_HANDOFF_CANCEL));

  c_acq_done :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_ACQ_DONE));

  c_epoch_skip :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_EPOCH_SKIP));

  c_ring_drop :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_RING_DROP));

  c_fe_gap :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_FE_GAP));

  c_fe_blank :
  cover property (@(posedge clk) disable iff (!rst_n) leaves(EV_FE_BLANK));

  c_event_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) event_dropped);

endmodule

bind bk_integ_events bk_cover_integ_events u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .event_valid  (event_valid),
    .event_pop    (event_pop),
    .event_kind   (event_head.kind),
    .event_dropped(event_dropped)
);
