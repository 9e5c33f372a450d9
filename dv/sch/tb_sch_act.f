dv/checkers/etm_sch_chk.sv
dv/sch/tb_sch_act.sv
