# ============================================================================
# whl.sby : conservation proof of the timing wheel
# ============================================================================
# Unbounded, by k-induction over 2 cycles with the strengthening invariants
# of etm_fv_whl_inv.sv, at 2 nodes. The timing properties are left out
# (ETM_FV_WHL_UNTIMED) and checked to a bound by whl_timing.sby.

[options]
mode  prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DETM_FV_WHL_UNTIMED -I rtl/include -G NUM_NODES=2 --top etm_fv_whl \
  rtl/etm_ram.v rtl/etm_fifo.v rtl/etm_whl_fifo.v rtl/etm_whl_queue.v rtl/etm_whl_tables.v \
  rtl/etm_whl_chain.v rtl/etm_whl_lane_issue.v rtl/etm_whl_lane_write.v \
  rtl/etm_whl_lane.v rtl/etm_whl.v \
  dv/formal/etm_fv_whl.sv dv/formal/etm_fv_whl_chk.sv dv/formal/etm_fv_whl_inv.sv
prep -top etm_fv_whl
flatten
opt_clean

[files]
rtl/include/etm_params.vh   build/fv/include_whl/etm_params.vh
rtl/include/etm_defs.vh     build/fv/include_whl/etm_defs.vh
rtl/include/etm_whl_defs.vh rtl/include/etm_whl_defs.vh
rtl/etm_ram.v               rtl/etm_ram.v
rtl/etm_fifo.v              rtl/etm_fifo.v
rtl/etm_whl_fifo.v          rtl/etm_whl_fifo.v
rtl/etm_whl_queue.v         rtl/etm_whl_queue.v
rtl/etm_whl_tables.v        rtl/etm_whl_tables.v
rtl/etm_whl_chain.v         rtl/etm_whl_chain.v
rtl/etm_whl_lane_issue.v    rtl/etm_whl_lane_issue.v
rtl/etm_whl_lane_write.v    rtl/etm_whl_lane_write.v
rtl/etm_whl_lane.v          rtl/etm_whl_lane.v
rtl/etm_whl.v               rtl/etm_whl.v
dv/formal/etm_fv_whl.sv     dv/formal/etm_fv_whl.sv
dv/formal/etm_fv_whl_chk.sv dv/formal/etm_fv_whl_chk.sv
dv/formal/etm_fv_whl_inv.sv dv/formal/etm_fv_whl_inv.sv
