# kap_async_fifo at depths 4 and 8: tracked entry, level bound and flags, unbounded
# (k-induction with the harness lemmas) with the two clocks at any ratio;
# covers by BMC to depth 40
[tasks]
depth4_prove depth4 prove
depth8_prove depth8 prove
depth4_cover depth4 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
multiclock on

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
depth4: read_slang --top kap_formal_async_fifo_env -G DEPTH=4 -G ADDR_W=2 kap_sync_bit.v kap_sync_vec.v kap_sync_rst.v kap_async_fifo.v kap_formal_async_fifo_env.sv
depth8: read_slang --top kap_formal_async_fifo_env -G DEPTH=8 -G ADDR_W=3 kap_sync_bit.v kap_sync_vec.v kap_sync_rst.v kap_async_fifo.v kap_formal_async_fifo_env.sv
prep -top kap_formal_async_fifo_env

[files]
../../rtl/common/kap_sync_bit.v
../../rtl/common/kap_sync_vec.v
../../rtl/common/kap_sync_rst.v
../../rtl/common/kap_async_fifo.v
kap_formal_async_fifo_env.sv
