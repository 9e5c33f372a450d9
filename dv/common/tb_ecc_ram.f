dv/common/etm_ecc_ref_pkg.sv
dv/common/tb_ecc_ram.sv
