-f rtl/common/kap_common.f
-f rtl/fft/kap_fft.f
dv/checkers/kap_reset_seen.sv
dv/checkers/kap_ram_rows_chk.sv
dv/checkers/kap_binds_common.sv
dv/checkers/kap_fft_chk.sv
dv/checkers/kap_binds_fft.sv
dv/unit/fft/tb_fft.sv
dv/unit/fft/fft_model.c
