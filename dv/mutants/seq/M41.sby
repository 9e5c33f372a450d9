# ============================================================================
# M41.sby : reset value of the due flag, wheel lane from reset
# ============================================================================

# The lane owns the chain and its initialization, which holds back every
# detach in the first cycle after reset, the only one that sees the reset value.
# The wheel is cut to the geometry of the wheel proofs so that the
# initialization takes eight cycles.
[miter]
top         etm_whl_lane
build       s256_q1_d4k
parameter   NUM_NODES           4
localparam  etm_params.vh       TIME_W              12
localparam  etm_params.vh       HR_W                4
localparam  etm_defs.vh         FINE_SLOTS          4
localparam  etm_defs.vh         FINE_SLOT_CYCLES    2
localparam  etm_defs.vh         COARSE_SLOTS        4
localparam  etm_defs.vh         COARSE_SLOT_CYCLES  8
reset       rst_n
cut         etm_ram

[options]
mode prove

[engines]
abc pdr
