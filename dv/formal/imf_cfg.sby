# Configuration crossing (kap_imf_cfg_core and kap_imf_xfer): whole and settled
# bundles, the latest applied set in effect once the crossing rests and, with the
# sample side loading at once, bounded transfer and apply times; the clocks at any
# ratio, or with a sample side reset the core clock the faster; unbounded (PDR);
# covers by BMC
[tasks]
free_prove free prove
eager_prove eager prove
reset_prove reset prove
reset_eager_prove reset_eager prove
free_cover free cover
eager_cover eager cover
reset_cover reset cover

[options]
prove: mode prove
cover: mode cover
free_cover: depth 60
reset_cover: depth 60
eager_cover: depth 60
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
free: read_slang --top kap_formal_imf_cfg_env -G FREE_W=3 -G EAGER=0 -G SAMPLE_RESET=0 +incdir+. kap_sync_bit.v kap_imf_xfer.v kap_imf_cfg_core.v kap_formal_imf_cfg_env.sv
eager: read_slang --top kap_formal_imf_cfg_env -G FREE_W=3 -G EAGER=1 -G SAMPLE_RESET=0 +incdir+. kap_sync_bit.v kap_imf_xfer.v kap_imf_cfg_core.v kap_formal_imf_cfg_env.sv
reset_eager: read_slang --top kap_formal_imf_cfg_env -G FREE_W=3 -G EAGER=1 -G SAMPLE_RESET=1 -G CORE_EDGES=1 +incdir+. kap_sync_bit.v kap_imf_xfer.v kap_imf_cfg_core.v kap_formal_imf_cfg_env.sv
reset: read_slang --top kap_formal_imf_cfg_env -G FREE_W=3 -G EAGER=0 -G SAMPLE_RESET=1 -G CORE_EDGES=1 +incdir+. kap_sync_bit.v kap_imf_xfer.v kap_imf_cfg_core.v kap_formal_imf_cfg_env.sv
prep -top kap_formal_imf_cfg_env

[files]
../../rtl/include/kap_imf.vh
../../rtl/common/kap_sync_bit.v
../../rtl/imf/kap_imf_xfer.v
../../rtl/imf/kap_imf_cfg_core.v
kap_formal_imf_cfg_env.sv
