`verilator_config
// ============================================================================
// lint_waivers.vlt : lint waivers, each with its reason
// ============================================================================

// The reset synchronizer drives an asynchronous reset from a flop on purpose
lint_off -rule SYNCASYNCNET -file "*etm_rst_sync.v"

// The decision monitor is observed by the testbench only
lint_off -rule UNUSEDSIGNAL -file "*etm_top.v" -match "*sch_mon_*"
