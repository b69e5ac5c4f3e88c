# M030: reset value of a stage-1 slot's drop count in the sample port
#
# A slot's drop count is only read through head_load, which needs valid_s1.
# valid_s1 is set by the FIFO read that makes the other slot stage 1, and a
# slot that is not stage 1 loads on every clock, so a reset value is never
# read. slot_drop, drop_s1, s1_slot, valid_s1 and head_load are left
# unmatched so that this holds inside one partition.
#
# sources: +incdir+rtl/include -f rtl/common/kap_common.f -f rtl/sp/kap_sp.f

[gold]
read_slang --top kap_sp -f gold.f

[gate]
read_slang --top kap_sp -f gate.f

[script]
prep -top kap_sp

[match kap_sp]
gold-nomatch slot_drop
gold-nomatch drop_s1
gold-nomatch s1_slot
gold-nomatch valid_s1
gold-nomatch head_load

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
