# ============================================================================
# dsc.sby : free-list proof of the descriptor store
# ============================================================================

[options]
mode  prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DETM_NUM_DESCRIPTORS=8 -I rtl/include --top etm_fv_dsc \
  rtl/etm_ram.v rtl/etm_ecc_enc.v rtl/etm_ecc_dec.v rtl/etm_ecc_err.v rtl/etm_ecc_scrub.v \
  rtl/etm_ecc_table.v rtl/etm_ecc_ram.v rtl/etm_fifo.v rtl/etm_dsc_refill.v rtl/etm_dsc.v \
  dv/formal/etm_fv_dsc.sv dv/formal/etm_fv_dsc_chk.sv dv/formal/etm_fv_ecc_inv.sv dv/formal/etm_fv_dsc_inv.sv
prep -top etm_fv_dsc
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
dv/formal/etm_fv_dsc.sv     dv/formal/etm_fv_dsc.sv
dv/formal/etm_fv_dsc_chk.sv dv/formal/etm_fv_dsc_chk.sv
dv/formal/etm_fv_ecc_inv.sv dv/formal/etm_fv_ecc_inv.sv
dv/formal/etm_fv_dsc_inv.sv dv/formal/etm_fv_dsc_inv.sv
