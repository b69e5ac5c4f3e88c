--timescale 1ps/1ps
-f rtl/common/kap_common.f
-f rtl/imf/kap_imf.f
dv/checkers/kap_binds_imf.sv
dv/unit/imf/tb_imf.sv
dv/model/kap_imf_model.c
dv/unit/imf/imf_dpi.c
