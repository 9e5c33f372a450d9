+incdir+rtl/include
rtl/etm_ram.v
rtl/etm_sync.v
rtl/etm_rst_sync.v
rtl/etm_fifo.v
rtl/etm_deq_budget.v
rtl/etm_deq.v
rtl/etm_adm.v
rtl/etm_dsc.v
rtl/etm_qtb.v
