# Commit scheduler at CHANNELS = 2: commit done within KAP_LOOP_COMMIT_CYCLES_MAX cycles,
# unbounded (k-induction with the harness lemmas); covers by BMC to depth 50
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 50

[engines]
smtbmc yices

[script]
read_slang --top kap_formal_sched_env -G CHANNELS=2 -G FREE_LANDING=0 -G CHECK_LATENCY=1 kap_ram_1r1w.v kap_loop_shift_add.v kap_loop_sched.v kap_formal_sched_env.sv
prep -top kap_formal_sched_env
flatten
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/kap_defs.vh
../../rtl/include/kap_loop.vh
../../rtl/common/kap_ram_macros.vh
../../rtl/common/kap_ram_1r1w.v
../../rtl/loop/kap_loop_shift_add.v
../../rtl/loop/kap_loop_sched.v
kap_formal_sched_env.sv
