-f rtl/cgen/kap_cgen.f
dv/checkers/kap_reset_seen.sv
dv/checkers/kap_cgen_chk.sv
dv/checkers/kap_binds_cgen.sv
dv/unit/cgen/tb_cgen.sv
