# Synthesis of one top from a file list, timed at the corner of the libraries given
#
# Words: top, file list, output folder. The environment gives SYNTH_LIBS (standard cells first,
# macros last, since the first library sets the units), SYNTH_DONT_USE, SYNTH_SDC, SYNTH_PARAMS
# (NAME=VALUE words), SYNTH_UNITS (modules kept with their ports) and SYNTH_THREADS.

lassign $argv top file_list out_dir

proc read_file_list {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*} $line {} line
    set line [string trim $line]
    if {$line ne ""} {
      lappend files $line
    }
  }
  close $handle
  return $files
}

# Libraries and design
set_thread_count $::env(SYNTH_THREADS)
read_liberty -dont_use $::env(SYNTH_DONT_USE) {*}$::env(SYNTH_LIBS)

set rtl_options [list -top $top -ignore_assertions]
foreach param $::env(SYNTH_PARAMS) {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options {*}[read_file_list $file_list]
if {$::env(SYNTH_UNITS) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_UNITS)
}

# Layout sizes nearly every loaded output buffer up from the smallest to BUFx4 or more against
# the port load of the constraints, so the estimate counts that size at the outputs
set_layout_estimate -port_buffer BUFx4_ASAP7_75t_R

# Registers keep their polarity so that the netlist can be proved against the RTL
set_design_rules -same_polarity
read_sdc $::env(SYNTH_SDC)
file mkdir $out_dir
synthesize -stages $out_dir/stages

# Reports
report_cell_usage
report_results
report_memories
report_estimate -path_count 4
report_checks -path_delay max -group_path_count 5
report_checks -path_delay min -group_path_count 3
report_wns -max
report_tns -max
report_wns -min

write_netlist $out_dir/$top.v

# Endpoint list for slack_report.py, between markers that it looks for
puts "BEGIN ENDPOINTS"
report_checks -path_delay max -format end -digits 1 -slack_max 100 -group_path_count 200000
puts "END ENDPOINTS"

# These slacks take ideal clocks and unbuffered wide nets, so synth.sh judges by FLOW-040 instead
puts "report_checks worst setup slack before repair: [worst_slack -max] ps"
