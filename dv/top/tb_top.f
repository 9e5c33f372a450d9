+incdir+dv/top
dv/checkers/etm_fifo_chk.sv
dv/checkers/etm_axis_chk.sv
dv/checkers/etm_axil_chk.sv
dv/checkers/etm_adm_chk.sv
dv/checkers/etm_dsc_chk.sv
dv/checkers/etm_dsc_refill_chk.sv
dv/checkers/etm_ecc_ram_chk.sv
dv/checkers/etm_qtb_chk.sv
dv/checkers/etm_deq_chk.sv
dv/checkers/etm_sch_chk.sv
dv/checkers/etm_sch_port_select_chk.sv
dv/checkers/etm_sch_list_chk.sv
dv/checkers/etm_sch_cache_chk.sv
dv/checkers/etm_tok_chk.sv
dv/checkers/etm_whl_chk.sv
dv/checkers/etm_cfg_chk.sv
dv/checkers/etm_cfg_shadow_chk.sv
dv/checkers/etm_cfg_closed_chk.sv
dv/checkers/etm_depth_scrub_chk.sv
dv/model/etm_model.c
dv/model/etm_disc.c
dv/common/etm_ecc_ref_pkg.sv
dv/top/etm_tb_pkg.sv
dv/top/tb_top.sv
dv/coverage/etm_top_cov.sv
