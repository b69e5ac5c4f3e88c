+incdir+rtl/include
rtl/cgen/kap_cgen_lfsr.v
rtl/cgen/kap_cgen_advance.v
rtl/cgen/kap_cgen_seek.v
rtl/cgen/kap_cgen_replica.v
rtl/cgen/kap_cgen.v
