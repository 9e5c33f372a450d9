# ============================================================================
# qtb.sby : per-queue order proof of queue table and store
# ============================================================================
# Unbounded, by k-induction over 2 cycles with the strengthening invariants
# of etm_fv_qtb_inv.sv, at 2 queues and 4 descriptors.

[options]
mode  prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DETM_NUM_DESCRIPTORS=4 -DETM_NUM_SUBSCRIBERS=2 -DETM_QUEUES_PER_SUBSCRIBER=1 -I rtl/include --top etm_fv_qtb \
  rtl/etm_ram.v rtl/etm_ecc_enc.v rtl/etm_ecc_dec.v rtl/etm_ecc_err.v rtl/etm_ecc_scrub.v \
  rtl/etm_ecc_table.v rtl/etm_ecc_ram.v rtl/etm_fifo.v rtl/etm_dsc_refill.v rtl/etm_dsc.v rtl/etm_qtb.v \
  dv/formal/etm_fv_qtb.sv dv/formal/etm_fv_qtb_chk.sv dv/formal/etm_fv_ecc_inv.sv dv/formal/etm_fv_qtb_inv.sv
prep -top etm_fv_qtb
flatten
opt_clean

[files]
rtl/include/etm_params.vh rtl/include/etm_params.vh
rtl/include/etm_defs.vh   rtl/include/etm_defs.vh
rtl/include/etm_ecc.vh    rtl/include/etm_ecc.vh
rtl/etm_ram.v               rtl/etm_ram.v
rtl/etm_ecc_enc.v           rtl/etm_ecc_enc.v
rtl/etm_ecc_dec.v           rtl/etm_ecc_dec.v
rtl/etm_ecc_err.v           rtl/etm_ecc_err.v
rtl/etm_ecc_scrub.v         rtl/etm_ecc_scrub.v
rtl/etm_ecc_table.v         rtl/etm_ecc_table.v
rtl/etm_ecc_ram.v           rtl/etm_ecc_ram.v
rtl/etm_fifo.v              rtl/etm_fifo.v
rtl/etm_dsc_refill.v        rtl/etm_dsc_refill.v
rtl/etm_dsc.v               rtl/etm_dsc.v
rtl/etm_qtb.v               rtl/etm_qtb.v
dv/formal/etm_fv_qtb.sv     dv/formal/etm_fv_qtb.sv
dv/formal/etm_fv_qtb_chk.sv dv/formal/etm_fv_qtb_chk.sv
dv/formal/etm_fv_ecc_inv.sv dv/formal/etm_fv_ecc_inv.sv
dv/formal/etm_fv_qtb_inv.sv dv/formal/etm_fv_qtb_inv.sv
