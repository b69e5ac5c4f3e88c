-f dv/tb/tb_top.f
-GCHANNELS=8
