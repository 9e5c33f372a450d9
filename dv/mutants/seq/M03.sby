# ============================================================================
# M03.sby : reset value of the green threshold, admission from reset
# ============================================================================

# The event word is read only with its valid, and the decision of the first
# cycle after reset, the only one that sees the reset value, has no valid.
[miter]
top      etm_adm
build    s256_q1_d4k
define   ETM_NUM_SUBSCRIBERS=4
reset    rst_n
cut      etm_ram
qualify  adm_evt_data  adm_evt_valid

[options]
mode prove

[engines]
abc pdr
