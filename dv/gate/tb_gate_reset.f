+incdir+rtl/include
dv/models/fakeregfile_64x64.v
dv/gate/tb_gate_reset.sv
