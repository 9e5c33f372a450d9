dv/checkers/etm_dsc_refill_chk.sv
dv/dsc/tb_refill.sv
