+define+ETM_ASAP7_MACROS
+define+TB_LARGE_RAM
rtl/etm_ram_asap7.v
dv/models/fakeregfile_64x64.v
dv/checkers/etm_fifo_chk.sv
dv/common/tb_wrappers.sv
