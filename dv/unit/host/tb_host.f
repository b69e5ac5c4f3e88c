-f rtl/common/kap_common.f
-f rtl/host/kap_host.f
+incdir+rtl/include
dv/checkers/kap_reset_seen.sv
dv/checkers/kap_axil_chk.sv
dv/checkers/kap_axis_chk.sv
dv/checkers/kap_binds_host.sv
dv/unit/host/tb_host.sv
dv/unit/host/tb_host_hdr.c
