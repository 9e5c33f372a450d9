+define+ETM_ASAP7_MACROS
rtl/etm_ram_asap7.v
dv/models/fakeregfile_64x64.v
-f dv/sch_smoke/sch_smoke.f
