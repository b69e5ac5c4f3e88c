+incdir+rtl/include
rtl/corr/kap_corr_step.v
rtl/corr/kap_corr_step_join.v
rtl/corr/kap_corr_trig.v
rtl/corr/kap_corr_window.v
rtl/corr/kap_corr_front.v
rtl/corr/kap_corr_phase.v
rtl/corr/kap_corr_next.v
rtl/corr/kap_corr_lanes.v
rtl/corr/kap_corr.v
