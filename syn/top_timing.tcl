# ============================================================================
# top_timing.tcl : etm_top timed from the unit layouts at one corner
# ============================================================================
# Times are in ps, the unit of the ASAP7 libraries.

set design       $::env(TOP_DESIGN)
set corner       $::env(TOP_CORNER)
set netlists     $::env(TOP_NETLISTS)
set parasitics   $::env(TOP_PARASITICS)
set sdc_file     $::env(TOP_SDC)
set report_dir   $::env(TOP_REPORTS)
set path_count   20

# ----------------------------------------------------------------------------
# Top level allowances
# ----------------------------------------------------------------------------
# The top level is not laid out. A wire between two units is timed at its
# routed delay inside the units plus the 100 ps that the unit budgets leave
# for it. A path through a cell of the top level has 100 ps more for that
# cell, so each wire on either side of the cell gets 50 ps and the cell is
# timed by its library. Wires from and to the chip's ports get nothing,
# because a unit at the chip's edge has the chip's own 500 ps. Hold takes
# every wire at its routed delay alone. Each wire between units also loads
# its driver with the 2 fF that the unit outputs were laid out against.
set unit_wire_delay    100
set top_wire_delay     50
set wire_load          2

# ----------------------------------------------------------------------------
# Libraries and netlists
# ----------------------------------------------------------------------------
foreach library $::env(TOP_LIBS) {
  read_liberty $library
}
foreach netlist $netlists {
  read_verilog $netlist
}

# A trial without some unit layouts times the rest, with those units as
# empty boxes. The assembly has failed already in that case.
if {[info exists ::env(TOP_BOXES)] && $::env(TOP_BOXES) ne ""} {
  link_design $design
} elseif {![link_design -no_black_boxes $design]} {
  puts "Error: $design does not link, a module or cell is missing"
  exit 1
}

# The constraints pick budgets by this name, and etm_top takes the chip's
set ::env(DESIGN_NAME) $design
read_sdc $sdc_file
set_propagated_clock [get_clocks clk]

foreach {instance spef} $parasitics {
  read_spef -path $instance $spef
}
report_parasitic_annotation -report_unannotated > $report_dir/unannotated_$corner.txt

# ----------------------------------------------------------------------------
# Connections of the top level
# ----------------------------------------------------------------------------
# A pin's place is the instance before its first /, "top" for a cell of the
# top level and "port" for a port of the chip
proc pin_place {pin} {
  set name [get_full_name $pin]
  set slash [string first / $name]
  if {$slash < 0} {
    return port
  }
  if {[string first / [string range $name [expr {$slash + 1}] end]] < 0} {
    return top
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

proc net_pins {net} {
  set driver ""
  set loads  {}
  set iterator [$net connected_pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {[$pin is_leaf]} {
      switch [get_property $pin direction] {
        output  { set driver $pin }
        input   { lappend loads $pin }
      }
    }
  }
  $iterator finish
  return [list $driver $loads]
}

# Drivers inside a unit that reach a load and have no parasitics, from the
# list above. Unread macro outputs and unused sum outputs are listed too.
proc count_unannotated {path} {
  set channel [open $path r]
  set count 0
  foreach line [split [read $channel] "\n"] {
    set name [string trim $line]
    if {$name eq "" || [string match "Found *" $name]} {
      if {[string match "*partially*" $name]} {
        break
      }
      continue
    }
    set pin [get_pins -quiet $name]
    if {$pin eq "" || [pin_place $pin] in {top port}} {
      continue
    }
    set net [get_nets -quiet -of_objects $pin]
    if {$net ne "" && [llength [lindex [net_pins $net] 1]] > 0} {
      incr count
    }
  }
  close $channel
  return $count
}

proc edge_delay {edge} {
  set delay 0.0
  foreach property {delay_max_rise delay_max_fall} {
    set value [get_property $edge $property]
    if {$value ne "" && $value > $delay} {
      set delay $value
    }
  }
  return $delay
}

# Every routed delay is read before any is set, because the first reading
# after a setting times the whole design again
set unannotated [count_unannotated $report_dir/unannotated_$corner.txt]
set clock_net   [get_full_name [get_nets -of_objects [get_ports clk]]]
set wires       {}
set wired_nets  {}

foreach net [get_nets *] {
  if {[get_full_name $net] eq $clock_net} {
    continue
  }
  lassign [net_pins $net] driver loads
  if {$driver eq ""} {
    continue
  }
  set driver_place [pin_place $driver]
  set wired 0
  foreach load $loads {
    set load_place [pin_place $load]
    if {$load_place eq $driver_place} {
      continue
    }
    set kind [expr {$driver_place eq "top" || $load_place eq "top" ? "top" : "unit"}]
    foreach edge [get_timing_edges -from $driver -to $load] {
      lappend wires [list $kind $driver $load [edge_delay $edge]]
    }
    set wired 1
  }
  if {$wired} {
    lappend wired_nets $net
  }
}

# ----------------------------------------------------------------------------
# Clock of the top level
# ----------------------------------------------------------------------------
# The top's tree is taken to reach every unit's clock port and the top's own
# registers at one time, as the unit budgets assume, so the clock wire is
# timed at its routed delay inside the units alone. The clock at the
# registers of each unit is listed to show what that assumption leaves.
array set earliest {}
array set latest   {}
foreach pin [all_registers -clock_pins] {
  set place [pin_place $pin]
  set early [get_property $pin arrival_min_rise]
  set late  [get_property $pin arrival_max_rise]
  if {$early eq "" || $late eq ""} {
    continue
  }
  if {![info exists earliest($place)] || $early < $earliest($place)} {
    set earliest($place) $early
  }
  if {![info exists latest($place)] || $late > $latest($place)} {
    set latest($place) $late
  }
}

# ----------------------------------------------------------------------------
# Allowances
# ----------------------------------------------------------------------------
set wire_lines {}
set wire_count(unit) 0
set wire_count(top)  0
foreach wire $wires {
  lassign $wire kind driver load routed
  set timed [expr {$routed + [set ${kind}_wire_delay]}]
  set_assigned_delay -net -max -from $driver -to $load $timed
  lappend wire_lines [format "%-5s %8.1f %8.1f  %s -> %s" $kind $routed $timed \
      [get_full_name $driver] [get_full_name $load]]
  incr wire_count($kind)
}
foreach net $wired_nets {
  set_load -max $wire_load $net
}

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
set channel [open $report_dir/clock_$corner.txt w]
puts $channel [format "%-16s %10s %10s" place earliest latest]
foreach place [lsort [array names earliest]] {
  puts $channel [format "%-16s %10.1f %10.1f" $place $earliest($place) $latest($place)]
}
close $channel

set channel [open $report_dir/wires_$corner.txt w]
puts $channel [format "%-5s %8s %8s  %s" kind routed timed "driver -> load"]
puts $channel [join $wire_lines "\n"]
close $channel

report_clock_latency > $report_dir/clock_latency_$corner.txt
report_checks -path_delay max -group_path_count $path_count -sort_by_slack \
    -format full_clock_expanded -fields {capacitance slew fanout net} \
    > $report_dir/setup_$corner.txt
report_checks -path_delay min -group_path_count $path_count -sort_by_slack \
    -format full_clock_expanded -fields {capacitance slew fanout net} \
    > $report_dir/hold_$corner.txt

# Worst path through the ports of each unit, the clock's excepted
set channel [open $report_dir/units_$corner.txt w]
puts $channel [format "%-16s %-6s %10s  %s" instance check slack "startpoint -> endpoint"]
foreach {instance spef} $parasitics {
  set ports {}
  foreach pin [get_pins -quiet $instance/*] {
    if {[get_full_name $pin] ne "$instance/clk"} {
      lappend ports $pin
    }
  }
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -through $ports -group_path_count 1] {
      if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
        set worst $path
      }
    }
    if {$worst ne ""} {
      puts $channel [format "%-16s %-6s %10.1f  %s -> %s" [get_full_name [get_cells $instance]] \
          $check [get_property $worst slack] \
          [get_full_name [get_property $worst startpoint]] \
          [get_full_name [get_property $worst endpoint]]]
    }
  }
}
close $channel

set channel [open $report_dir/top_checks_$corner.txt w]
puts $channel [format "%s setup %.1f" $corner [worst_slack -max]]
puts $channel [format "%s hold %.1f" $corner [worst_slack -min]]
puts $channel "wires unit $wire_count(unit)"
puts $channel "wires top $wire_count(top)"
puts $channel "unannotated $unannotated"
close $channel
