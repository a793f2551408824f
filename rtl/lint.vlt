`verilator_config

// Waivers for the lint target. Each names the rule, where it applies and why.

// The concurrent assertions read every reset in their disable iff clause, which counts here as a
// synchronous use of an asynchronous reset. Resets are the only nets named *rst_n.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// bk_pkg holds the constants and helpers of every unit, and one build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/bk_pkg.sv"
