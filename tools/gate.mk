# ============================================================================
# gate.mk : simulator options of the gate-level runs
# ============================================================================

# Cell models run at zero delay with their timing checks off, from X
GATE_SIM_OPTS := -nospecify

export GATE_SIM_OPTS
