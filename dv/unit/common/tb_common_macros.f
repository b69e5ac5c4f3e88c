--timescale 1ps/1ps
-f rtl/common/kap_common_macros.f
-f rtl/common/sim/kap_macros_sim.f
dv/checkers/kap_reset_seen.sv
dv/checkers/kap_fifo_chk.sv
dv/checkers/kap_async_fifo_chk.sv
dv/checkers/kap_ram_rows_chk.sv
dv/checkers/kap_binds_common.sv
dv/checkers/kap_formal_fifo_chk.sv
dv/checkers/kap_formal_async_fifo_chk.sv
dv/checkers/kap_formal_binds_common.sv
dv/unit/common/tb_common_ram_1r1w.sv
dv/unit/common/tb_common_ram_sp.sv
dv/unit/common/tb_common_fifo.sv
dv/unit/common/tb_common_sync.sv
dv/unit/common/tb_common_ram_rows.sv
dv/unit/common/tb_common.sv
