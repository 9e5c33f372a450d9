dv/common/etm_ecc_ref_pkg.sv
dv/checkers/etm_fifo_chk.sv
dv/checkers/etm_dsc_chk.sv
dv/checkers/etm_dsc_refill_chk.sv
dv/checkers/etm_ecc_ram_chk.sv
dv/checkers/etm_qtb_chk.sv
dv/enq/tb_qd.sv
