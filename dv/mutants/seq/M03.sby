# ============================================================================
# M03.sby : reset value of the green threshold, admission from reset
# ============================================================================

# The threshold is read only by the decision stage, whose valid is low in
# reset and in the first cycle after it. Its reset value reaches only the
# outcome's drop reason, which leaves as part of the event word while the event
# valid is low. The proof is by induction with every register of the two
# copies asserted equal, the drop reason one cycle after the threshold.
[miter]
top         etm_adm
build       s256_q1_d4k
reset       rst_n
cut         etm_ram
qualify     adm_evt_data  adm_evt_valid
strengthen
settle      w_reason_q

[options]
mode  prove
depth 3

[engines]
smtbmc yices
