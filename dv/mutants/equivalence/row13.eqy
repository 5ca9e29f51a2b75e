# Row 13: admission's request ready resets high instead of low, so it differs
# only in reset and in the first cycle after it. The ingress request valid is
# reset in the same cycles, so no request is taken or dropped differently, and
# the fault shows only at the unit's own request port. We prove it at the top
# with every unit but the ingress and admission left as a box, and leave the
# request handshake and admission's ready unmatched. Run by run.py in the row's
# folder, where gold/ holds rtl/ and rtl/ the faulty copy.
#
# We try the sat strategy first, a single yosys run that closes a small
# partition for about a tenth of the processor time of an sby run. What sat
# leaves unknown within its depth and time limit goes on to the sby strategy,
# and a failure found by either ends the proof. Admission's counters, queue
# state and pushout choice named below are too wide for sat or cost it more than
# sby, so they go straight to sby.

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

[strategy sat]
use sat
depth 2
timeout 2
noapply utm_top.u_admit.accept
noapply utm_top.u_admit.fold_late_link_next
noapply utm_top.u_admit.fold_late_next
noapply utm_top.u_admit.fold_link_next
noapply utm_top.u_admit.fold_pop_next
noapply utm_top.u_admit.link_select
noapply utm_top.u_admit.lookup_select
noapply utm_top.u_admit.need_next
noapply utm_top.u_admit.pool
noapply utm_top.u_admit.pop_select
noapply utm_top.u_admit.qstate.cell_count
noapply utm_top.u_admit.qstate.head
noapply utm_top.u_admit.qstate.head_length
noapply utm_top.u_admit.qstate.pkt_count
noapply utm_top.u_admit.qstate.tail
noapply utm_top.u_admit.qstate.tail_length
noapply utm_top.u_admit.queue_class
noapply utm_top.u_admit.queue_pushout
noapply utm_top.u_admit.reach_next
noapply utm_top.u_admit.u_counters.excess_next
noapply utm_top.u_admit.u_counters.flight_excess_late_next
noapply utm_top.u_admit.u_counters.flight_excess_next
noapply utm_top.u_admit.u_counters.in_flight_late_next
noapply utm_top.u_admit.u_counters.in_flight_next
noapply utm_top.u_admit.u_counters.occupancy_next
noapply utm_top.u_admit.u_counters.over_headroom_next
noapply utm_top.u_admit.u_counters.qstate.cell_count
noapply utm_top.u_admit.u_counters.qstate.head
noapply utm_top.u_admit.u_counters.qstate.head_length
noapply utm_top.u_admit.u_counters.qstate.pkt_count
noapply utm_top.u_admit.u_counters.qstate.tail
noapply utm_top.u_admit.u_counters.qstate.tail_length
noapply utm_top.u_ingress.request_load

[strategy sby]
use sby
engine abc pdr
