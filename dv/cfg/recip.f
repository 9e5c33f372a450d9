dv/cfg/tb_etm_cfg_pkg.sv
dv/cfg/tb_etm_cfg_recip.sv
