-f rtl/common/kap_common.f
-f rtl/loop/kap_loop.f
dv/checkers/kap_reset_seen.sv
dv/checkers/kap_loop_chk.sv
dv/checkers/kap_binds_loop.sv
dv/checkers/kap_formal_sched_chk.sv
dv/checkers/kap_formal_binds_loop.sv
dv/unit/loop/loop_ref_pkg.sv
dv/unit/loop/tb_loop.sv
