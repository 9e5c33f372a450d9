dv/checkers/etm_ram_ecc_chk.sv
dv/common/tb_ecc.sv
