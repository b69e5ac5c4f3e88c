-f rtl/common/kap_common.f
-f rtl/cgen/kap_cgen.f
-f rtl/fft/kap_fft.f
-f rtl/acq/kap_acq.f
dv/checkers/kap_reset_seen.sv
dv/checkers/kap_fifo_chk.sv
dv/checkers/kap_ram_rows_chk.sv
dv/checkers/kap_binds_common.sv
dv/checkers/kap_formal_fifo_chk.sv
dv/checkers/kap_formal_async_fifo_chk.sv
dv/checkers/kap_formal_binds_common.sv
dv/checkers/kap_async_fifo_chk.sv
dv/checkers/kap_fft_chk.sv
dv/checkers/kap_binds_fft.sv
dv/checkers/kap_cgen_chk.sv
dv/checkers/kap_binds_cgen.sv
dv/checkers/kap_acq_chk.sv
dv/checkers/kap_binds_acq.sv
dv/unit/acq/tb_acq.sv
