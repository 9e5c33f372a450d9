`verilator_config
// ============================================================================
// lint_waivers.vlt : lint waivers, each with its reason
// ============================================================================

// The reset synchronizer drives an asynchronous reset from a flop on purpose
lint_off -rule SYNCASYNCNET -file "*etm_rst_sync.v"

// The decision monitor is observed by the testbench only
lint_off -rule UNUSEDSIGNAL -file "*etm_top.v" -match "*sch_mon_*"

// The token lanes and the append words write their own initial words and
// keep their counters in etm_ecc_table, so their protected RAMs leave the
// clear sweep and counter ports unconnected
lint_off -rule PINMISSING -file "*etm_tok_lane.v" -match "*missing pin: 'err_*'"
lint_off -rule PINMISSING -file "*etm_tok_lane.v" -match "*missing pin: 'init_done'"
lint_off -rule PINMISSING -file "*etm_sch_cache.v" -match "*missing pin: 'err_*'"
lint_off -rule PINMISSING -file "*etm_sch_cache.v" -match "*missing pin: 'init_done'"
