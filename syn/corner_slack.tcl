# Worst setup and hold slack of each corner after the final extraction
set report [open $::env(REPORTS_DIR)/corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report "corner $corner setup $setup hold $hold"
}
close $report
