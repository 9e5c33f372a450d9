rtl/etm_whl_lane_issue.v
rtl/etm_whl_lane_write.v
rtl/etm_whl_lane.v
rtl/etm_whl.v
dv/formal/etm_fv_dsc.sv
dv/formal/etm_fv_dsc_chk.sv
dv/formal/etm_fv_qtb.sv
dv/formal/etm_fv_qtb_chk.sv
dv/formal/etm_fv_whl.sv
dv/formal/etm_fv_whl_chk.sv
dv/formal/tb_fv.sv
dv/formal/tb_fv_whl_stall.sv
