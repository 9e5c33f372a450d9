dv/checkers/etm_fifo_chk.sv
dv/checkers/etm_sch_chk.sv
dv/checkers/etm_sch_port_select_chk.sv
dv/checkers/etm_sch_list_chk.sv
dv/checkers/etm_sch_cache_chk.sv
dv/sch_smoke/tb_sch_smoke.sv
