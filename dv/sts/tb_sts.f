dv/checkers/etm_sts_chk.sv
dv/sts/tb_sts.sv
