`verilator_config

// Waivers for the lint target. Each names the rule, where it applies and why.

// The concurrent assertions read every reset in their disable iff clause, which counts here as a
// synchronous use of an asynchronous reset. Resets are the only nets named *rst_n.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// The same holds for the last stage of the core reset synchronizer, whose copies leave bk_glue as
// the units' resets and which lint names by that register.
lint_off -rule SYNCASYNCNET -file "*rtl/bk_reset_copies.sv" -match "*last_q*"

// bk_pkg holds the constants and helpers of every unit, and one build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/bk_pkg.sv"

// bk_top passes on only the sample index of bk_fe's frame, which the testbenches watch whole; the
// lanes and the capture take the enabled copy, lane_frame.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bk_top.sv" -match "*'frame'*"
