# gatesyn script of tools/port_audit.sh: the synthesis of synth.tcl, then the port paths against the
# budgets of the constraints
source tools/synth.tcl

# The estimate's latest paths from and to ports, with buffers that layout will add
puts "port audit: estimate"
report_estimate -path_count 4

# Every port path behind its budget before repair, one line per endpoint. These take ideal clocks
# and leave wide nets unbuffered, so they read worse than the estimate.
puts "port audit: outputs before repair"
report_checks -to [all_outputs] -slack_max 0 -group_path_count 100000 -format end
puts "port audit: inputs before repair"
report_checks -from [all_inputs] -slack_max 0 -group_path_count 100000
puts "port audit: end"
