// Proof properties of the event queue, bound into every instance for simulation
bind bk_integ_events bk_integ_events_checker #(
    .CFG    (CFG),
    .event_t(event_t)
) u_formal_checker (.*);
