+incdir+rtl/include
rtl/acq/kap_acq_sincos.v
rtl/acq/kap_acq_rotator.v
rtl/acq/kap_acqfe_capture.v
rtl/acq/kap_acqfe_ring.v
rtl/acq/kap_acqfe_reader.v
rtl/acq/kap_acqfe.v
rtl/acq/kap_acq_walk.v
rtl/acq/kap_acq_peak.v
rtl/acq/kap_acq_xspec.v
rtl/acq/kap_acq_ncoh.v
rtl/acq/kap_acq_fine.v
rtl/acq/kap_acq_result.v
rtl/acq/kap_acq_ctrl.v
rtl/acq/kap_acq_resq.v
rtl/acq/kap_acq_regs.v
rtl/acq/kap_acqseq.v
