+define+ETM_ASAP7_MACROS
rtl/etm_ram_asap7.v
dv/models/fakeregfile_64x64.v
dv/common/etm_ecc_ref_pkg.sv
dv/checkers/etm_ecc_ram_chk.sv
dv/common/tb_ecc.sv
