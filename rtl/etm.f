+incdir+rtl/include
rtl/etm_ram.v
rtl/etm_sync.v
rtl/etm_rst_sync.v
rtl/etm_fifo.v
