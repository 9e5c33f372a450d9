dv/checkers/etm_fifo_chk.sv
dv/checkers/etm_whl_chk.sv
dv/whl/tb_whl.sv
