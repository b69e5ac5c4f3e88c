# M017: reset value of land_reconf_s4 in the correlator's stage 4
#
# The flag holds its reset value only in the first cycle after reset, when
# valid_s4, epoch_s4, active_s4 and active_after_s4 are still low, so the word
# write, the first flag, the due flag and the latch entry all ignore it. These
# flags and everything land_reconf_s4 drives are left unmatched, so the proof
# sees them together.
#
# sources: +incdir+rtl/include -f rtl/common/kap_common.f rtl/cgen/kap_cgen_lfsr.v rtl/cgen/kap_cgen_advance.v -f rtl/corr/kap_corr.f

[gold]
read_slang --top kap_corr -G CHANNELS=2 -f gold.f

[gate]
read_slang --top kap_corr -G CHANNELS=2 -f gate.f

[script]
prep -top kap_corr
# The X propagation of the PDR strategy takes no memory cells, so the channel
# words and the lookup tables become flops.
memory_map
opt_clean

[match kap_corr]
gold-nomatch u_next.land_reconf_s4
gold-nomatch u_next.due_qualify_s4
gold-nomatch u_next.due_next_s4
gold-nomatch u_next.epoch_cnt_next_s4
gold-nomatch u_next.partial_next_s4
gold-nomatch u_next.first_next_s4
gold-nomatch u_next.word_next_s4
gold-nomatch u_next.latch_epoch_cnt_s4
gold-nomatch u_next.latch_data_s4
gold-nomatch u_next.latch_active_s4
gold-nomatch u_next.close_old_s4
gold-nomatch u_next.close_s4
gold-nomatch u_next.epoch_s4
gold-nomatch u_next.active_s4
gold-nomatch u_next.active_after_s4
gold-nomatch u_next.valid_s4
gold-nomatch u_words.wr_en
gold-nomatch u_words.wr_data
gold-nomatch first_next_s4
gold-nomatch word_next_s4
gold-nomatch valid_s4
gold-nomatch valid_pipe

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
