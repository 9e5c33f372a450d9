# ============================================================================
# etm.sdc : timing constraints for Electra-TM and its units
# ============================================================================
# Times are in ps, the unit of the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period       2500
set setup_uncertainty  100
set hold_uncertainty   20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
set input_delay_max    500
set input_delay_min    50
set output_delay_max   500
set output_delay_min   20
set port_driver        BUFx2_ASAP7_75t_R
set port_load          2

# rst_n of a unit is released by the synchronizer of the top, so its release
# is timed like data. port_pause gets delays too and is cut below.
set data_inputs    [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs   [all_outputs]

set_input_delay  -clock clk -max $input_delay_max  $data_inputs
set_input_delay  -clock clk -min $input_delay_min  $data_inputs
set_output_delay -clock clk -max $output_delay_max $data_outputs
set_output_delay -clock clk -min $output_delay_min $data_outputs

set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load $data_outputs

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# port_pause is a level from MAC flow control with no clock relation to clk.
# It enters through a two-flop synchronizer, so the path to the first stage is
# cut to avoid timing a crossing that has no defined arrival.
set pause_ports [get_ports -quiet port_pause*]
if {[llength $pause_ports] > 0} {
  set_false_path -from $pause_ports
}
