# ============================================================================
# corner_slack.tcl : worst setup and hold slack of each corner
# ============================================================================
# Sourced after the final report, on the extracted layout.

set channel [open $::env(REPORTS_DIR)/6_corner_slack.txt w]
foreach corner $::env(CORNERS) {
  puts $channel [format "%s setup %.1f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "%s hold %.1f" $corner [worst_slack -min -corner $corner]]
}
close $channel
