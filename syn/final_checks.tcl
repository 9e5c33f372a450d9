# ============================================================================
# final_checks.tcl : per-corner slack and unrouted nets of a layout
# ============================================================================
# Sourced after the final report, on the extracted layout.

set channel [open $::env(REPORTS_DIR)/6_final_checks.txt w]

# Worst slack of each corner
foreach corner $::env(CORNERS) {
  puts $channel [format "%s setup %.1f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "%s hold %.1f" $corner [worst_slack -min -corner $corner]]
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "all unrouted $unrouted"
close $channel
