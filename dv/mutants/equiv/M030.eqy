# M030: reset value of drop_s1 in the sample port
#
# drop_s1 is only read through head_load, which needs valid_s1, and valid_s1
# is set by the same FIFO read that loads drop_s1. drop_s1, valid_s1 and
# head_load are left unmatched so that this holds inside one partition.
#
# sources: +incdir+rtl/include -f rtl/common/kap_common.f -f rtl/sp/kap_sp.f

[gold]
read_slang --top kap_sp -f gold.f

[gate]
read_slang --top kap_sp -f gate.f

[script]
prep -top kap_sp

[match kap_sp]
gold-nomatch drop_s1
gold-nomatch valid_s1
gold-nomatch head_load

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
