+incdir+rtl/include
-f rtl/common/kap_common.f
rtl/cgen/kap_cgen_lfsr.v
rtl/cgen/kap_cgen_advance.v
-f rtl/corr/kap_corr.f
dv/checkers/kap_reset_seen.sv
dv/checkers/kap_corr_chk.sv
dv/checkers/kap_binds_corr.sv
dv/unit/corr/tb_corr.sv
