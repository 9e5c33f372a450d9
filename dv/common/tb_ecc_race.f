dv/common/etm_ecc_ref_pkg.sv
dv/checkers/etm_ram_ecc_chk.sv
dv/common/tb_ecc_race.sv
