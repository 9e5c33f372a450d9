-f rtl/etm.f
-f dv/top/tb_top.f
dv/models/fakeregfile_128x64.v
dv/gate/etm_gate_lockstep.sv
