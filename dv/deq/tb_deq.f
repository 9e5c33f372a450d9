dv/checkers/etm_fifo_chk.sv
dv/checkers/etm_axis_chk.sv
dv/checkers/etm_deq_chk.sv
dv/deq/tb_deq.sv
