# M011: count left at all ones after the fold step of the commit sequencer
#
# No state between the fold and the return to IDLE reads count, and IDLE
# clears it before a commit can use it. count, state and the nets decoded
# from them are left unmatched, and every register that depends on the
# sequencer is merged into one partition, so PDR finds that invariant once.
# The sequencer is proved on its own with all inputs free, which covers any
# environment kap_loop gives it.
#
# sources: +incdir+rtl/include -f rtl/common/kap_common.f -f rtl/loop/kap_loop.f

[gold]
read_slang --top kap_loop_sched -G CHANNELS=2 -f gold.f

[gate]
read_slang --top kap_loop_sched -G CHANNELS=2 -f gate.f

[script]
prep -top kap_loop_sched
# The X propagation of the PDR strategy takes no memory cells, so the shadow
# RAM becomes flops.
memory_map
opt_clean

[match kap_loop_sched]
gold-nomatch count
gold-nomatch state
gold-nomatch gold_chunk
gold-nomatch glo_chunk
gold-nomatch fold_glo
gold-nomatch fold_gold
gold-nomatch gold_total
gold-nomatch glo_total
gold-nomatch mac_resolve
gold-nomatch u_shift_add.loop_chunk
gold-nomatch u_shift_add.loop_resolve
gold-nomatch u_shift_add.chunk_sum
gold-nomatch u_shift_add.chunk_carry_in
gold-nomatch u_shift_add.chunk_total

[collect *]
join *

[partition kap_loop_sched]
merge loop_seek_start,done,err,decide,commit_ch,commit_kind,next_seq,mac_load,mac_step,carr_carry,carr_word,code_frac,code_inc,elapsed,elapsed_borrow,ts_late,fold_acc,seek_chip,seek_g1_state,seek_g2_state,seek_nwin,seek_win,u_shift_add.chunk_carry,u_shift_add.result,u_shift_add.loop_load_acc,u_shift_add.loop_load_mcand,u_shift_add.loop_load_mplier

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
