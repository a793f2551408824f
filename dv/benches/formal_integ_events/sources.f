// The event queue with the proof's properties bound in
rtl/bk_pkg.sv
rtl/bk_ram_1r1w.sv
rtl/bk_integ_events.sv
formal/integ_events/bk_integ_events_checker.sv
formal/integ_events/bk_integ_events_bind.sv
