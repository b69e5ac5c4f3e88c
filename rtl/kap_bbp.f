+incdir+rtl/include
-f rtl/common/kap_common.f
-f rtl/sp/kap_sp.f
-f rtl/imf/kap_imf.f
-f rtl/cgen/kap_cgen.f
-f rtl/corr/kap_corr.f
-f rtl/loop/kap_loop.f
-f rtl/host/kap_host.f
-f rtl/fft/kap_fft.f
-f rtl/acq/kap_acq.f
rtl/kap_bbp.v
