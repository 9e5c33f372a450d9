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

# Before the clock tree is built the clock is ideal, so a registered output
# looks a whole tree latency earlier than it will be, and placement leaves
# its register far inside a large unit. Global placement sources this file
# again with PLACE_OUTPUT_LATENCY set, which adds that latency to every
# maximum output delay. No later step sees it.
set output_latency [expr {[info exists ::env(PLACE_OUTPUT_LATENCY)] ? $::env(PLACE_OUTPUT_LATENCY) : 0}]
set port_driver        BUFx2_ASAP7_75t_R
set port_load          2

# rst_n of a unit is released by the synchronizer of the top, so its release
# is timed like data. port_pause gets delays too and is cut below.
set data_inputs    [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs   [all_outputs]

set_input_delay  -clock clk -max $input_delay_max  $data_inputs
set_input_delay  -clock clk -min $input_delay_min  $data_inputs
set_output_delay -clock clk -max [expr {$output_delay_max + $output_latency}] $data_outputs
set_output_delay -clock clk -min $output_delay_min $data_outputs

set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load $data_outputs

# ----------------------------------------------------------------------------
# Unit boundary budgets
# ----------------------------------------------------------------------------
# A unit laid out alone takes the budgets of its name, from the synthesis top
# or the layout's design name. For every connection between two units the
# driver's maximum output delay and the receiver's maximum input delay add up
# to 2,500 ps: 2,300 ps for the two units and 100 ps for the wire between
# them. A connection through a gate of the top level adds 100 ps for it.
# Ports of the chip keep the budgets above. An output to another unit is held
# until the receiver's 50 ps minimum input delay, which is a minimum output
# delay of the hold uncertainty less those 50 ps.
set boundary_units         {etm_adm etm_cfg etm_deq etm_dsc etm_qtb etm_sch etm_sts etm_tok etm_whl}
set boundary_output_max    1800
set boundary_output_min    [expr {$hold_uncertainty - $input_delay_min}]
set boundary_input_max     700

set budget_unit ""
foreach name {SYNTH_TOP DESIGN_NAME} {
  if {$budget_unit eq "" && [info exists ::env($name)]} {
    set budget_unit $::env($name)
  }
}

set chip_ports {
  etm_adm  {s_axis_enq_tvalid s_axis_enq_tready s_axis_enq_tdata
            m_axis_free_tvalid m_axis_free_tready m_axis_free_tdata}
  etm_cfg  {s_axil_* irq}
  etm_deq  {m_axis_deq_tdata m_axis_deq_tdest m_axis_deq_tuser port_pause}
}

# Outputs through logic, and the ports of paths that cross three or four
# units in one cycle. The release record leaves the dequeue unit early,
# because it becomes the token engine's notice, which withholds the wheel's
# wake-up that the scheduler's group level takes in the same cycle.
# The scheduler's decision monitor has no receiver in etm_top, where only
# the testbench's checkers read it, so it takes the 500 ps of a chip output.
# The wheel's evaluation request valid is registered, but the wheel's clock
# tree took 370 to 570 ps in its layouts, so a registered output's 600 ps
# is too little. It gets 700 ps, and the token engine's eval_valid inputs,
# whose paths reach its configuration RAM bypass, keep 1,600 ps.
# Unit     Output                     Max
set output_budgets {
  etm_adm  adm_dsc_wr_desc            1550
  etm_adm  adm_qtb_desc               1550
  etm_adm  adm_used_count             1700
  etm_adm  adm_init_done              1500
  etm_cfg  cfg_tbl_index              1250
  etm_cfg  cfg_tbl_id                 1500
  etm_cfg  cfg_tbl_write              1500
  etm_cfg  cfg_tbl_wdata              1500
  etm_cfg  cfg_tbl_tok_valid          1500
  etm_cfg  cfg_ecc_clear              1500
  etm_deq  m_axis_deq_tvalid           600
  etm_deq  deq_rel_valid              2000
  etm_deq  deq_rel_data               2000
  etm_dsc  dsc_qtb_fetch_data          900
  etm_dsc  dsc_qtb_fetch_err           900
  etm_dsc  dsc_qtb_fetch_next          900
  etm_dsc  dsc_qtb_fetch_next_err     1000
  etm_dsc  dsc_fatal                   500
  etm_dsc  dsc_init_done              1500
  etm_qtb  qtb_dsc_link_valid          700
  etm_qtb  qtb_dsc_link_desc           700
  etm_qtb  qtb_deq_data                650
  etm_qtb  qtb_fatal                   700
  etm_qtb  qtb_init_done              1500
  etm_sch  sch_whl_q_wake_ready       1500
  etm_sch  sch_whl_s_wake_ready       1500
  etm_sch  sch_whl_g_wake_ready       1500
  etm_sch  sch_fatal                   500
  etm_sch  sch_mon_valid               500
  etm_sch  sch_mon_spent               500
  etm_sch  sch_mon_data                500
  etm_sch  sch_init_done              1500
  etm_sts  sts_init_done              1500
  etm_tok  q_eval_ready               1400
  etm_tok  q_evres_kind               1400
  etm_tok  q_evres_time               1400
  etm_tok  q_evres_exact              1400
  etm_tok  q_notice_valid             1650
  etm_tok  q_notice_node              1650
  etm_tok  s_eval_ready               1400
  etm_tok  s_evres_kind               1400
  etm_tok  s_evres_time               1400
  etm_tok  s_evres_exact              1400
  etm_tok  s_notice_valid             1650
  etm_tok  s_notice_node              1650
  etm_tok  g_eval_ready               1400
  etm_tok  g_evres_kind               1400
  etm_tok  g_evres_time               1400
  etm_tok  g_evres_exact              1400
  etm_tok  g_notice_valid             1650
  etm_tok  g_notice_node              1650
  etm_tok  tok_init_done              1500
  etm_whl  eval_valid                 1700
  etm_whl  eval_node                  1600
  etm_whl  eval_kind                  1600
  etm_whl  wake_valid                 1050
  etm_whl  wake_node                  1050
  etm_whl  wake_kind                  1050
  etm_whl  wake_hr                     500
  etm_whl  init_done                  1500
}

# Unit     Input                      Max
set input_budgets {
  etm_adm  cfg_tbl_index              1250
  etm_adm  cfg_tbl_id                 1000
  etm_adm  cfg_tbl_write              1000
  etm_adm  cfg_tbl_wdata              1000
  etm_adm  init_done                  1100
  etm_adm  deq_rel_valid               500
  etm_adm  deq_rel_data                500
  etm_cfg  adm_used_count              800
  etm_cfg  init_done                  1100
  etm_deq  qtb_deq_data               1850
  etm_dsc  adm_dsc_wr_desc             950
  etm_dsc  qtb_dsc_link_valid         1800
  etm_dsc  qtb_dsc_link_desc          1800
  etm_dsc  sch_dsc_refill_valid        800
  etm_dsc  cfg_dsc_ecc_clear          1000
  etm_dsc  deq_rel_valid               500
  etm_dsc  deq_rel_data                500
  etm_qtb  adm_qtb_desc                950
  etm_qtb  dsc_qtb_fetch_data         1600
  etm_qtb  dsc_qtb_fetch_err          1600
  etm_qtb  dsc_qtb_fetch_next         1600
  etm_qtb  dsc_qtb_fetch_next_err     1500
  etm_qtb  cfg_qtb_ecc_clear          1000
  etm_sch  cfg_tbl_index              1250
  etm_sch  cfg_tbl_id                 1000
  etm_sch  cfg_tbl_write              1000
  etm_sch  cfg_tbl_wdata              1000
  etm_sch  sch_ecc_clear              1000
  etm_sch  init_done                  1100
  etm_sch  deq_rel_valid               500
  etm_sch  deq_rel_data                500
  etm_sch  whl_q_wake_valid           1450
  etm_sch  whl_q_wake_node            1450
  etm_sch  whl_q_wake_kind            1450
  etm_sch  whl_q_wake_hr              2000
  etm_sch  whl_s_wake_valid           1450
  etm_sch  whl_s_wake_node            1450
  etm_sch  whl_s_wake_kind            1450
  etm_sch  whl_s_wake_hr              2000
  etm_sch  whl_g_wake_valid           1450
  etm_sch  whl_g_wake_node            1450
  etm_sch  whl_g_wake_kind            1450
  etm_sch  whl_g_wake_hr              2000
  etm_sts  cfg_tbl_index              1250
  etm_sts  cfg_tbl_id                 1000
  etm_sts  deq_rel_valid               500
  etm_sts  deq_rel_data                500
  etm_tok  cfg_tbl_index              1250
  etm_tok  cfg_tbl_id                 1000
  etm_tok  cfg_tbl_write              1000
  etm_tok  cfg_tbl_wdata              1000
  etm_tok  cfg_tbl_valid              1000
  etm_tok  tok_ecc_clear              1000
  etm_tok  deq_rel_valid               500
  etm_tok  deq_rel_data                500
  etm_tok  q_eval_valid                800
  etm_tok  q_eval_node                 900
  etm_tok  q_eval_kind                 900
  etm_tok  s_eval_valid                800
  etm_tok  s_eval_node                 900
  etm_tok  s_eval_kind                 900
  etm_tok  g_eval_valid                800
  etm_tok  g_eval_node                 900
  etm_tok  g_eval_kind                 900
  etm_whl  eval_ready                 1100
  etm_whl  evres_kind                 1100
  etm_whl  evres_time                 1100
  etm_whl  evres_exact                1100
  etm_whl  notice_valid                850
  etm_whl  notice_node                 850
  etm_whl  wake_ready                 1000
}

if {[lsearch -exact $boundary_units $budget_unit] >= 0} {
  set boundary_inputs  $data_inputs
  set boundary_outputs $data_outputs
  foreach {unit patterns} $chip_ports {
    if {$unit eq $budget_unit} {
      set boundary_inputs  [delete_from_list $boundary_inputs [get_ports -quiet $patterns]]
      set boundary_outputs [delete_from_list $boundary_outputs [get_ports -quiet $patterns]]
    }
  }
  set_input_delay  -clock clk -max $boundary_input_max  $boundary_inputs
  set_output_delay -clock clk -max [expr {$boundary_output_max + $output_latency}] $boundary_outputs
  set_output_delay -clock clk -min $boundary_output_min $boundary_outputs

  foreach {unit port delay} $output_budgets {
    if {$unit eq $budget_unit} {
      set_output_delay -clock clk -max [expr {$delay + $output_latency}] [get_ports $port]
    }
  }
  foreach {unit port delay} $input_budgets {
    if {$unit eq $budget_unit} {
      set_input_delay -clock clk -max $delay [get_ports $port]
    }
  }

  # The release record reaches five units, and the assembled timing gives
  # each of their wires the port load, so the record is laid out against
  # five. Against one, its driver was sized for a single wire.
  if {$budget_unit eq "etm_deq"} {
    set_load [expr {5 * $port_load}] [get_ports -quiet deq_rel_*]
  }
}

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

# The scheduler's port select registers of its first cycle are built 400 ps
# ahead of the clock in synthesis alone. Layout added about 400 ps over the
# synthesis estimate on these paths, whose nets span the flops of all 512
# groups, so the netlist keeps that time for the wires. Layout times them
# at the clock.
# A design that holds the scheduler must find these registers, because a
# renamed register would otherwise lose the margin without a message.
# Where synthesis keeps the port select as its own module, its cells are
# named through a slash (u_port.u_select/cand_valid).
set select_patterns {}
foreach separator {. /} {
  foreach register {cand_* alt_* excess_alone* excess_idle*} {
    lappend select_patterns *u_port.u_select$separator$register
  }
}
set select_registers [get_cells -quiet $select_patterns]
if {[info exists ::env(SYNTH_TOP)]} {
  set boxes [expr {[info exists ::env(SYNTH_BLACKBOXES)] ? $::env(SYNTH_BLACKBOXES) : ""}]
  set holds_scheduler [expr {$::env(SYNTH_TOP) eq "etm_sch" ||
                             ($::env(SYNTH_TOP) eq "etm_top" && [lsearch -exact $boxes etm_sch] < 0)}]
  if {$holds_scheduler && [llength $select_registers] == 0} {
    error "no port select registers of the scheduler match the synthesis margin"
  }
  if {[llength $select_registers] > 0} {
    set_max_delay 2100 -to $select_registers
  }
}
