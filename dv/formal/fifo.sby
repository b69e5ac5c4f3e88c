# kap_fifo at depth 3 (not a power of two) and 4: tracked entry, level bound and
# flags, unbounded (k-induction with the harness lemmas); covers by BMC to depth 20
[tasks]
depth3_prove depth3 prove
depth4_prove depth4 prove
depth3_cover depth3 cover
depth4_cover depth4 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
depth3: read_slang --top kap_formal_fifo_env -G DEPTH=3 -G ADDR_W=2 kap_fifo.v kap_formal_fifo_env.sv
depth4: read_slang --top kap_formal_fifo_env -G DEPTH=4 -G ADDR_W=2 kap_fifo.v kap_formal_fifo_env.sv
prep -top kap_formal_fifo_env

[files]
../../rtl/common/kap_fifo.v
kap_formal_fifo_env.sv
