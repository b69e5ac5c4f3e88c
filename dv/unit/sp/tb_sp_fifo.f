--timescale 1ps/1ps
-f rtl/common/kap_common.f
dv/checkers/kap_reset_seen.sv
dv/checkers/kap_fifo_chk.sv
dv/checkers/kap_async_fifo_chk.sv
dv/checkers/kap_binds_common.sv
dv/checkers/kap_formal_fifo_chk.sv
dv/checkers/kap_formal_async_fifo_chk.sv
dv/checkers/kap_formal_binds_common.sv
dv/unit/sp/tb_sp_fifo.sv
