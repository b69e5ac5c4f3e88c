+incdir+rtl/include
rtl/imf/kap_imf_sat.v
rtl/imf/kap_imf_blank.v
rtl/imf/kap_imf_notch.v
rtl/imf/kap_imf_requant.v
rtl/imf/kap_imf_dp.v
rtl/imf/kap_imf_xfer.v
rtl/imf/kap_imf_cfg_core.v
rtl/imf/kap_imf.v
