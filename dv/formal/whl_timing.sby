# ============================================================================
# whl_timing.sby : bounded timing check of the timing wheel
# ============================================================================
# Every wheel property to 24 cycles from reset, the two timing properties
# (no early drain, the cursor never passes a listed entry) among them.

[options]
mode  bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -DFORMAL -I rtl/include --top etm_fv_whl \
  rtl/etm_ram.v rtl/etm_fifo.v rtl/etm_whl_fifo.v rtl/etm_whl_queue.v rtl/etm_whl_tables.v \
  rtl/etm_whl_chain.v rtl/etm_whl_lane_issue.v rtl/etm_whl_lane_write.v \
  rtl/etm_whl_lane.v rtl/etm_whl.v \
  dv/formal/etm_fv_whl.sv dv/formal/etm_fv_whl_chk.sv
prep -top etm_fv_whl
flatten
opt_clean

[files]
rtl/include/etm_params.vh build/fv/include_whl/etm_params.vh
rtl/include/etm_defs.vh   build/fv/include_whl/etm_defs.vh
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
