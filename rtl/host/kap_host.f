+incdir+rtl/include
rtl/host/kap_host_axil.v
rtl/host/kap_host_regs.v
rtl/host/kap_host_latch.v
rtl/host/kap_host_meas.v
rtl/host/kap_host_acq.v
rtl/host/kap_host_imf.v
rtl/host/kap_host.v
