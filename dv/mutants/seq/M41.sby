# ============================================================================
# M41.sby : reset value of the due flag, wheel lane from reset
# ============================================================================

# The lane owns the chain and its initialization, which holds back every
# detach in the first cycle after reset, the only one that sees the reset
# value. No other register of the lane differs then, so the proof is by
# induction with every register of the two copies asserted equal.
[miter]
top         etm_whl_lane
build       s256_q1_d4k
reset       rst_n
cut         etm_ram
strengthen

[options]
mode  prove
depth 3

[engines]
smtbmc yices
