+define+ETM_ASAP7_MACROS
rtl/etm_ram_asap7.v
