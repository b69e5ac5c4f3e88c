# kap_imf_xfer at a 3-bit bundle: whole and settled bundles, one take per
# transfer and, with the destination taking at once, completion within 10 rounds;
# with a reset of either side alone, whole and settled bundles; unbounded (PDR);
# covers by BMC
[tasks]
free_prove free prove
eager_prove eager prove
dst_reset_prove dst_reset prove
src_reset_prove src_reset prove
free_cover free cover
eager_cover eager cover
dst_reset_cover dst_reset cover
src_reset_cover src_reset cover

[options]
prove: mode prove
cover: mode cover
free_cover: depth 60
dst_reset_cover: depth 60
src_reset_cover: depth 60
eager_cover: depth 64
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
free: read_slang --top kap_formal_imf_xfer_env -G WIDTH=3 -G EAGER=0 -G DST_RESET=0 kap_sync_bit.v kap_imf_xfer.v kap_formal_imf_xfer_env.sv
eager: read_slang --top kap_formal_imf_xfer_env -G WIDTH=3 -G EAGER=1 -G DST_RESET=0 kap_sync_bit.v kap_imf_xfer.v kap_formal_imf_xfer_env.sv
dst_reset: read_slang --top kap_formal_imf_xfer_env -G WIDTH=3 -G EAGER=0 -G DST_RESET=1 -G SRC_EDGES=1 kap_sync_bit.v kap_imf_xfer.v kap_formal_imf_xfer_env.sv
src_reset: read_slang --top kap_formal_imf_xfer_env -G WIDTH=3 -G EAGER=1 -G SRC_RESET=3 kap_sync_bit.v kap_imf_xfer.v kap_formal_imf_xfer_env.sv
prep -top kap_formal_imf_xfer_env

[files]
../../rtl/common/kap_sync_bit.v
../../rtl/imf/kap_imf_xfer.v
kap_formal_imf_xfer_env.sv
