# An arrival that cannot fit evicts nothing: make formal runs every task
[tasks]
keeps design
start design
unfit lists
counts lists
reach design

[options]
counts: mode prove
~counts: mode bmc
keeps: depth 36
start: depth 21
unfit: depth 26
counts: depth 1
reach: depth 26
reach: expect fail
timeout 840

[engines]
counts: smtbmc yices
~counts: abc bmc3

[script]
# The unfit and counts tasks run against the queue manager stand-in, whose
# rules the order tasks prove on the queue manager.
design: read_slang -DUTM_SMALL -DUTM_FORMAL_FIT -DUTM_FORMAL_REACH -DUTM_FORMAL_PACKET_SOURCE -DUTM_FORMAL_FREE_SCHED -DUTM_FORMAL_FREE_DEQ -F dv/formal/utm_formal.f --top utm_formal_top
lists: read_slang -DUTM_SMALL -DUTM_FORMAL_FIT -DUTM_FORMAL_REACH -DUTM_FORMAL_PACKET_SOURCE -DUTM_FORMAL_FREE_SCHED -DUTM_FORMAL_FREE_DEQ -DUTM_FORMAL_LIST_QMGR -F dv/formal/utm_formal.f --top utm_formal_top
prep -top utm_formal_top
# Memories are mapped here so that reads past the end of a short FIFO get
# witness names, and bracketed names are hidden so that traces replay.
memory_map -formal
rename -hide w:*\[*\]
opt_clean
keeps: chformal -assert -remove t:$check c:u_props.fit_refused_keeps_all c:u_props.fit_evict_for_arrival %u %d
start: chformal -assert -remove t:$check c:u_props.fit_start_for_arrival %d
unfit: chformal -assert -remove t:$check c:u_props.fit_unfit_refused %d
counts: chformal -assert -remove t:$check c:u_props.fit_counts_bounded c:u_props.lemma_* %u %d
reach: chformal -assert -remove t:$check c:u_props.reach_fit %d
# Each task must keep exactly the assertions it names
keeps: select -assert-count 2 c:u_props.fit_*
start: select -assert-count 1 c:u_props.fit_*
unfit: select -assert-count 1 c:u_props.fit_*
counts: select -assert-count 1 c:u_props.fit_*
counts: select -assert-count 15 c:u_props.lemma_*
reach: select -assert-count 1 c:u_props.reach_*

[files]
rtl rtl
dv/formal dv/formal
