`verilator_config
// ============================================================================
// coverage.vlt : coverage counters on the RTL only
// ============================================================================

coverage_off -file "dv/*"
