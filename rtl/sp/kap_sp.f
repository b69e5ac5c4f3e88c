+incdir+rtl/sp
rtl/sp/kap_sp.v
