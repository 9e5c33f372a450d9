+incdir+dv/sch
dv/checkers/etm_sch_chk.sv
dv/checkers/etm_sch_port_select_chk.sv
dv/checkers/etm_sch_list_chk.sv
dv/checkers/etm_sch_cache_chk.sv
dv/sch/tb_sch.sv
