# Worst setup and hold slack of each corner after the final extraction
set report [open $::env(REPORTS_DIR)/corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report "corner $corner setup $setup hold $hold"
}
close $report

# Clocks of the final timing, and the clock ports of the top
set report [open $::env(REPORTS_DIR)/constraints.rpt w]
foreach clock [all_clocks] {
  set sources {}
  foreach source [get_property $clock sources] {
    lappend sources [get_full_name $source]
  }
  puts $report "clock [get_name $clock] period [get_property $clock period] sources [join $sources]"
}
foreach name {clk fe_clk} {
  if {[llength [get_ports -quiet $name]] > 0} {
    puts $report "port $name"
  }
}

# Ports without a minimum or maximum delay, and endpoints that nothing times
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  > $::env(REPORTS_DIR)/check_setup.rpt

# The layout check reads a report without this line as cut short
puts $report "end"
close $report
