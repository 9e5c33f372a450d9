dv/model/etm_model.c
dv/model/etm_disc.c
dv/top/etm_tb_pkg.sv
dv/top/tb_model.sv
