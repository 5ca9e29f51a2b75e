# Row 9: the counter sample loads a carry of one for offsets 0x18 and 0x1C of a
# queue's counter block. Those offsets decode as no counter, so the access ends
# with PSLVERR and the sample is never read, and every counter access samples
# again before its read data and the holding register are loaded. We leave the
# access state, the decode and the sampled carry unmatched, so the proof follows
# them to those registers. Run by run.py in the row's folder, where gold/ holds
# rtl/ and rtl/ the faulty copy.

[gold]
read_slang --best-effort-hierarchy --allow-toplevel-iface-ports -F gold/utm_top.f --top utm_regs
hierarchy -top utm_regs
blackbox utm_stat_counter* utm_regs_config*
flatten
prep -top utm_regs

[gate]
read_slang --best-effort-hierarchy --allow-toplevel-iface-ports -F rtl/utm_top.f --top utm_regs
hierarchy -top utm_regs
blackbox utm_stat_counter* utm_regs_config*
flatten
prep -top utm_regs

[match utm_regs]
gold-nomatch state
gate-nomatch state
gold-nomatch decode_counter
gate-nomatch decode_counter
gold-nomatch hit_counter
gate-nomatch hit_counter
gold-nomatch counter_kind
gate-nomatch counter_kind
gold-nomatch u_counters.sample*
gate-nomatch u_counters.sample*
gold-nomatch counter_sample_carry
gate-nomatch counter_sample_carry
gold-nomatch counter_value
gate-nomatch counter_value
gold-nomatch read_data
gate-nomatch read_data

[collect *]
join *

[strategy sby]
use sby
engine abc pdr
