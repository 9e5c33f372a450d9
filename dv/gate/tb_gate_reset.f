+incdir+rtl/include
dv/models/fakeregfile_128x64.v
dv/gate/tb_gate_reset.sv
