dv/checkers/etm_fifo_chk.sv
dv/common/tb_wrappers.sv
