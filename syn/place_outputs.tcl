# ============================================================================
# place_outputs.tcl : output delays with the tree latency for placement
# ============================================================================
# Sourced before global placement. The scheduler's tree reaches its registers
# 410 to 500 ps after the clock pin, and a registered output has 600 ps for
# that and its wire to the pin, so its register must sit near the pin. The
# later steps load the constraints of the floorplan, without the latency.

set ::env(PLACE_OUTPUT_LATENCY) 450
source [file join [file dirname [info script]] etm.sdc]
unset ::env(PLACE_OUTPUT_LATENCY)
