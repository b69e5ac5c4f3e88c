+incdir+rtl/include
rtl/loop/kap_loop_shift_add.v
rtl/loop/kap_loop_sched.v
rtl/loop/kap_loop_dq.v
rtl/loop/kap_loop_cordic.v
rtl/loop/kap_loop_div.v
rtl/loop/kap_loop_log.v
rtl/loop/kap_loop_track.v
rtl/loop/kap_loop_proc.v
rtl/loop/kap_loop_rec.v
rtl/loop/kap_loop.v
