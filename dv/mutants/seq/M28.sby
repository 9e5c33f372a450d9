# ============================================================================
# M28.sby : reset value of the candidate valid, port select from reset
# ============================================================================

# The candidate is rewritten in the first phase 0 and read only in phase 1.
# The scheduler holds the phase low in reset and in the first cycle after it.
# The group state is too large for pdr, so every register of the two copies
# is asserted equal, the candidate valid from the cycle after reset, and the
# proof is by induction.
[miter]
top          etm_sch_port
build        s256_q1_d4k
reset        rst_n
environment  sch_phase.svh
strengthen

[options]
mode  prove
depth 3

[engines]
smtbmc yices
