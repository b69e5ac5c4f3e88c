-f rtl/kap_bbp.f
dv/checkers/kap_reset_seen.sv
dv/checkers/kap_fifo_chk.sv
dv/checkers/kap_async_fifo_chk.sv
dv/checkers/kap_sp_chk.sv
dv/checkers/kap_cgen_chk.sv
dv/checkers/kap_corr_chk.sv
dv/checkers/kap_loop_chk.sv
dv/checkers/kap_axil_chk.sv
dv/checkers/kap_axis_chk.sv
dv/checkers/kap_top_chk.sv
dv/checkers/kap_acq_chk.sv
dv/checkers/kap_formal_fifo_chk.sv
dv/checkers/kap_formal_async_fifo_chk.sv
dv/checkers/kap_formal_sched_chk.sv
dv/checkers/kap_formal_commit_chk.sv
dv/checkers/kap_ram_rows_chk.sv
dv/checkers/kap_binds_common.sv
dv/checkers/kap_binds_sp.sv
dv/checkers/kap_binds_cgen.sv
dv/checkers/kap_binds_corr.sv
dv/checkers/kap_binds_loop.sv
dv/checkers/kap_binds_host.sv
dv/checkers/kap_binds_top.sv
dv/checkers/kap_binds_acq.sv
dv/checkers/kap_formal_binds_common.sv
dv/checkers/kap_formal_binds_loop.sv
dv/checkers/kap_formal_binds_top.sv
dv/checkers/kap_binds_imf.sv
dv/checkers/kap_cover_chk.sv
+incdir+dv/tb
dv/tb/kap_tb_if.sv
dv/tb/kap_tb_pkg.sv
dv/tb/kap_imf_tap.sv
dv/tb/tb_top.sv
dv/model/kap_rng.c
dv/model/kap_code.c
dv/model/kap_ifgen.c
dv/model/kap_track.c
dv/model/kap_loop_model.c
dv/model/kap_imf_model.c
dv/model/kap_check.c
dv/model/kap_dpi.c
dv/model/kap_acq_model.c
dv/model/kap_acq_dpi.c
