+incdir+dv/cfg
dv/checkers/etm_fifo_chk.sv
dv/checkers/etm_axil_chk.sv
dv/checkers/etm_cfg_chk.sv
dv/checkers/etm_cfg_shadow_chk.sv
dv/checkers/etm_cfg_closed_chk.sv
dv/cfg/tb_etm_cfg_pkg.sv
dv/cfg/tb_etm_cfg_unit.sv
dv/cfg/tb_etm_cfg.sv
dv/cfg/etm_cfg_hdr.c
