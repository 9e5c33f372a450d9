-f dv/formal/tb_fv.f
+define+ETM_FV_INV
dv/formal/etm_fv_ecc_inv.sv
dv/formal/etm_fv_dsc_inv.sv
dv/formal/etm_fv_qtb_inv.sv
dv/formal/etm_fv_whl_inv.sv
