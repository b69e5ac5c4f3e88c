+incdir+rtl/common
rtl/common/kap_sync_bit.v
rtl/common/kap_sync_vec.v
rtl/common/kap_sync_rst.v
rtl/common/kap_fifo.v
rtl/common/kap_async_fifo.v
rtl/common/kap_ram_sp.v
rtl/common/kap_ram_1r1w.v
rtl/common/kap_ram_rows.v
