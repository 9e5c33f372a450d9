-f rtl/etm.f
-f dv/top/tb_top.f
dv/models/fakeregfile_64x64.v
dv/gate/etm_gate_lockstep.sv
