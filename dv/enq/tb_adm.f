dv/checkers/etm_fifo_chk.sv
dv/checkers/etm_adm_chk.sv
dv/enq/tb_adm.sv
