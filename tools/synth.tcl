# ============================================================================
# synth.tcl : gatesyn run for one top at one build
# ============================================================================
# The file lists name paths from the repository root, so run it from there.

set top          $env(SYNTH_TOP)
set out_dir      $env(SYNTH_OUT)
set file_lists   $env(SYNTH_FILE_LISTS)
set sources      $env(SYNTH_SOURCES)
set libraries    $env(SYNTH_LIBS)
set dont_use     $env(SYNTH_DONT_USE)
set sdc_file     $env(SYNTH_SDC)
set threads      $env(SYNTH_THREADS)
set tie_low      $env(SYNTH_TIE_LOW)
set tie_high     $env(SYNTH_TIE_HIGH)
set report_depth [expr {[info exists env(SYNTH_REPORT_DEPTH)] ? $env(SYNTH_REPORT_DEPTH) : ""}]
set blackboxes   [expr {[info exists env(SYNTH_BLACKBOXES)] ? $env(SYNTH_BLACKBOXES) : ""}]
set parameters   [expr {[info exists env(SYNTH_PARAMETERS)] ? $env(SYNTH_PARAMETERS) : ""}]
set kept_modules [expr {[info exists env(SYNTH_KEEP)] ? $env(SYNTH_KEEP) : ""}]
set path_count   20

# ----------------------------------------------------------------------------
# File lists
# ----------------------------------------------------------------------------
set include_dirs {}
set defines      {}
set rtl_files    {}

proc add_source {path} {
  global rtl_files
  if {[lsearch -exact $rtl_files $path] < 0} {
    lappend rtl_files $path
  }
}

foreach list_file $file_lists {
  set channel [open $list_file r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      foreach dir [lrange [split $line "+"] 2 end] {
        if {$dir ne ""} {
          lappend include_dirs $dir
        }
      }
    } elseif {[string match "+define+*" $line]} {
      foreach define [lrange [split $line "+"] 2 end] {
        if {$define ne ""} {
          lappend defines $define
        }
      }
    } else {
      add_source $line
    }
  }
  close $channel
}

foreach path $sources {
  add_source $path
}

# ----------------------------------------------------------------------------
# Libraries and rules
# ----------------------------------------------------------------------------
set_thread_count $threads

# The first library sets the time unit, so the macros come last
foreach library $libraries {
  read_liberty $library
}
set_dont_use -quiet $dont_use
set_tie_cells -high $tie_high -low $tie_low -per_port

# Registers keep the polarity of the RTL so that equivalence can pair them
set_design_rules -same_polarity

# ----------------------------------------------------------------------------
# Design and constraints
# ----------------------------------------------------------------------------
set read_options [list -top $top]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
foreach define $defines {
  lappend read_options -define $define
}
foreach module $blackboxes {
  lappend read_options -blackbox $module
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
# Kept modules are optimized across their borders so that each instance can
# be counted. Large designs may still have repeated modules built once, so
# such a run is for the counts and is not used for timing or layout.
if {$report_depth ne ""} {
  set_keep_hierarchy -all -across
}
# Kept modules are built in place with the ports of their text. No logic
# crosses their borders, which equivalence then finds in the RTL as well.
if {$kept_modules ne ""} {
  set_keep_hierarchy -in_place {*}$kept_modules
}
read_rtl {*}$read_options {*}$rtl_files
read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
file mkdir $out_dir
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  synthesize -stages $out_dir/stages
} else {
  synthesize
}

# ----------------------------------------------------------------------------
# Netlist and reports
# ----------------------------------------------------------------------------
# Layout and the part-by-part equivalence take a flat netlist
if {$report_depth ne "" || $kept_modules ne ""} {
  write_netlist -flat $out_dir/$top.v
} else {
  write_netlist $out_dir/$top.v
}
report_results                                 > $out_dir/results.txt
report_cell_usage -flat                        > $out_dir/cells.txt
report_checks -path_count $path_count          > $out_dir/paths.txt
report_checks -path_count 200 -format end      > $out_dir/endpoints.txt
report_estimate -path_count 4                  > $out_dir/estimate.txt

proc read_lines {path} {
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  return $lines
}

# Estimate paths with their logic depth, and the lowest slack
set digest         [open $out_dir/worst_paths.txt w]
set estimate_slack nan
set path_line      ""
foreach line [concat [read_lines $out_dir/estimate.txt] [list ""]] {
  if {[regexp {^Path from (\S+) to (\S+): .*slack (-?[0-9.]+)$} $line -> startpoint endpoint slack]} {
    set path_line $line
    set depth     0
    if {$estimate_slack eq "nan" || $slack < $estimate_slack} {
      set estimate_slack $slack
    }
  } elseif {$path_line ne "" && [regexp {^\s+[0-9]} $line] && ![string match "*what drives*" $line]} {
    incr depth
  } elseif {$path_line ne "" && [string trim $line] eq ""} {
    puts $digest [format "%10.1f %4d  %s -> %s" $slack $depth $startpoint $endpoint]
    set path_line ""
  }
}
close $digest

# Unit summary line
set cell_count     0
set macro_count    0
set cell_area      0.0
foreach cell [get_cells *] {
  incr cell_count
  set area [get_property $cell area]
  if {$area ne ""} {
    set cell_area [expr {$cell_area + $area}]
  }
  if {[get_property $cell is_macro]} {
    incr macro_count
  }
}

# all_registers also returns the macros
set register_count [expr {[llength [all_registers -cells]] - $macro_count}]
set ideal_slack    [worst_slack -max]

# Worst setup slack at each data port, one line a bus, against the port
# budgets of the constraints
array set port_slack {}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
  set key   [list [get_property $port direction] $bus]
  set slack [get_property $port slack_max]
  if {![info exists port_slack($key)] || $slack < $port_slack($key)} {
    set port_slack($key) $slack
  }
}
set channel [open $out_dir/ports.txt w]
puts $channel [format "%-9s %-40s %12s" direction port slack]
foreach key [lsort [array names port_slack]] {
  set slack $port_slack($key)
  puts $channel [format "%-9s %-40s %12s" [lindex $key 0] [lindex $key 1] \
      [expr {$slack >= 1e29 ? "untimed" : [format "%.1f" $slack]}]]
}
close $channel

# ----------------------------------------------------------------------------
# Instance report
# ----------------------------------------------------------------------------
# Cells, registers and macros under each instance down to the report depth,
# each count holding the instances below it
if {$report_depth ne ""} {
  array set is_register {}
  foreach cell [all_registers -cells] {
    set is_register([get_full_name $cell]) 1
  }

  array set instance_cells     {}
  array set instance_registers {}
  array set instance_macros    {}
  foreach cell [get_cells *] {
    set name  [get_full_name $cell]
    set path  [lrange [split $name /] 0 end-1]
    set macro [get_property $cell is_macro]
    set flop  [expr {!$macro && [info exists is_register($name)]}]
    set levels [expr {min([llength $path], $report_depth)}]
    for {set level 0} {$level <= $levels} {incr level} {
      set instance [join [concat [list $top] [lrange $path 0 [expr {$level - 1}]]] /]
      if {![info exists instance_cells($instance)]} {
        set instance_cells($instance)     0
        set instance_registers($instance) 0
        set instance_macros($instance)    0
      }
      incr instance_cells($instance)
      incr instance_registers($instance) $flop
      incr instance_macros($instance)    $macro
    }
  }

  set channel [open $out_dir/instances.txt w]
  puts $channel [format "%-56s %9s %9s %7s" instance cells registers macros]
  foreach instance [lsort [array names instance_cells]] {
    puts $channel [format "%-56s %9d %9d %7d" $instance \
        $instance_cells($instance) $instance_registers($instance) $instance_macros($instance)]
  }
  close $channel
}

set channel [open $out_dir/summary.txt w]
puts $channel [format "%-10s %8d %8d %6d %12.1f %10s %10.1f" \
    $top $cell_count $register_count $macro_count $cell_area $estimate_slack $ideal_slack]
close $channel
