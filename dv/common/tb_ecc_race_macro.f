+define+ETM_ASAP7_MACROS
rtl/etm_ram_asap7.v
dv/models/fakeregfile_128x64.v
dv/common/etm_ecc_ref_pkg.sv
dv/checkers/etm_ram_ecc_chk.sv
dv/common/tb_ecc_race.sv
