# Row 13: admission's request ready resets high instead of low, so it differs
# only in reset and in the first cycle after it. The ingress request valid is
# reset in the same cycles, so no request is taken or dropped differently, and
# the fault shows only at the unit's own request port. We prove it at the top
# with every unit but the ingress and admission left as a box, and leave the
# request handshake and admission's ready unmatched. Run by run.py in the row's
# folder, where gold/ holds rtl/ and rtl/ the faulty copy.

[gold]
read_slang --best-effort-hierarchy -F gold/sim_macros.f -F gold/utm_top.f --top utm_top
hierarchy -top utm_top
blackbox utm_bufmgr* utm_qmgr* utm_pushout* utm_sched* utm_deq* utm_regs* utm_stat_counter* utm_ram_1r1w* utm_sync_fifo* utm_data_buf* fakeregfile*
flatten
prep -top utm_top

[gate]
read_slang --best-effort-hierarchy -F rtl/sim_macros.f -F rtl/utm_top.f --top utm_top
hierarchy -top utm_top
blackbox utm_bufmgr* utm_qmgr* utm_pushout* utm_sched* utm_deq* utm_regs* utm_stat_counter* utm_ram_1r1w* utm_sync_fifo* utm_data_buf* fakeregfile*
flatten
prep -top utm_top

[match utm_top]
gold-nomatch u_admit.ready
gate-nomatch u_admit.ready
gold-nomatch *req_ready*
gate-nomatch *req_ready*
gold-nomatch *req_valid*
gate-nomatch *req_valid*

[collect *]
join *

[strategy sby]
use sby
engine abc pdr
