# An arrival that cannot fit evicts nothing: make formal runs every task
[tasks]
decide_state admit
decide_sums admit
decide_margin admit
decide admit
decide_reach admit
run pushout
run_reach pushout
counts lists
unfit lists
keeps design
start design
reach design

[options]
decide_state: mode prove
decide_state: depth 3
decide_sums: mode prove
decide_sums: depth 3
decide_margin: mode prove
decide_margin: depth 3
decide: mode prove
decide: depth 3
run: mode prove
run: depth 3
counts: mode prove
counts: depth 1
decide_reach: mode bmc
decide_reach: depth 24
run_reach: mode bmc
run_reach: depth 16
unfit: mode bmc
unfit: depth 22
keeps: mode bmc
keeps: depth 38
start: mode bmc
start: depth 23
reach: mode bmc
reach: depth 28
decide_reach: expect fail
run_reach: expect fail
reach: expect fail
decide_state: timeout 1800
decide_sums: timeout 1800
decide_margin: timeout 1800
decide: timeout 1800
decide_reach: timeout 1800
run: timeout 1800
run_reach: timeout 1800
counts: timeout 840
unfit: timeout 1800
keeps: timeout 1800
start: timeout 1800
reach: timeout 1800

[engines]
decide_state: smtbmc yices
decide_sums: smtbmc yices
decide_margin: smtbmc yices
decide: smtbmc yices
run: smtbmc yices
counts: smtbmc yices
decide_reach: abc bmc3
run_reach: abc bmc3
unfit: abc bmc3
keeps: abc bmc3
start: abc bmc3
reach: abc bmc3

[script]
# The decision and run tasks each prove one unit against free stand-ins of the
# units it talks to. The counts and unfit tasks run against the queue manager
# stand-in, whose rules the order tasks prove on the queue manager.
admit: read_slang -DUTM_SMALL -DUTM_FORMAL_REACH -F rtl/utm_top.f dv/formal/utm_ghost_pkg.sv dv/formal/utm_fit_admit_top.sv --top utm_fit_admit_top
pushout: read_slang -DUTM_SMALL -DUTM_FORMAL_REACH -F rtl/utm_top.f dv/formal/utm_ghost_pkg.sv dv/formal/utm_fit_pushout_top.sv --top utm_fit_pushout_top
design: read_slang -DUTM_SMALL -DUTM_FORMAL_FIT -DUTM_FORMAL_REACH -DUTM_FORMAL_PACKET_SOURCE -DUTM_FORMAL_FREE_SCHED -DUTM_FORMAL_FREE_DEQ -F dv/formal/utm_formal.f --top utm_formal_top
lists: read_slang -DUTM_SMALL -DUTM_FORMAL_FIT -DUTM_FORMAL_REACH -DUTM_FORMAL_PACKET_SOURCE -DUTM_FORMAL_FREE_SCHED -DUTM_FORMAL_FREE_DEQ -DUTM_FORMAL_LIST_QMGR -F dv/formal/utm_formal.f --top utm_formal_top
admit: prep -top utm_fit_admit_top
pushout: prep -top utm_fit_pushout_top
design: prep -top utm_formal_top
lists: prep -top utm_formal_top
# Memories are mapped here so that reads past the end of a short FIFO get
# witness names, and bracketed names are hidden so that traces replay.
memory_map -formal
rename -hide w:*\[*\]
opt_clean
# The decision's lemmas are proved in a chain of tasks, each assuming only what
# the tasks before it prove: admission's state, then the sums of the decision
# cycle one by one, then their total, then the properties. Proved together in
# one induction the same lemmas gave no answer in four minutes.
decide_state: chformal -assert -remove t:$check c:lemma_pool c:lemma_map c:lemma_control c:lemma_enables %u %u %u %d
decide_sums: chformal -assert2assume c:lemma_pool c:lemma_map c:lemma_control c:lemma_enables
decide_sums: chformal -assert -remove t:$check c:lemma_decide_* c:lemma_decide_reach %d %d
decide_margin: chformal -assert2assume c:lemma_* c:lemma_decide_reach %d
decide_margin: chformal -assert -remove t:$check c:lemma_decide_reach %d
decide: chformal -assert2assume c:lemma_*
decide: chformal -assert -remove t:$check c:fit_* %d
run: chformal -assert -remove t:$check c:fit_* c:lemma_* %u %d
decide_reach: chformal -assert -remove t:$check c:reach_decide %d
run_reach: chformal -assert -remove t:$check c:reach_run %d
keeps: chformal -assert -remove t:$check c:u_props.fit_refused_keeps_all c:u_props.fit_evict_for_arrival %u %d
start: chformal -assert -remove t:$check c:u_props.fit_start_for_arrival %d
unfit: chformal -assert -remove t:$check c:u_props.fit_unfit_refused %d
counts: chformal -assert -remove t:$check c:u_props.fit_counts_bounded c:u_props.lemma_* %u %d
reach: chformal -assert -remove t:$check c:u_props.reach_fit %d
# Each task must keep exactly the assertions it names
decide_state: select -assert-count 4 t:$check r:FLAVOR=assert %i
decide_sums: select -assert-count 6 t:$check r:FLAVOR=assert %i c:lemma_decide_* %i
decide_sums: select -assert-count 6 t:$check r:FLAVOR=assert %i
decide_margin: select -assert-count 1 t:$check r:FLAVOR=assert %i c:lemma_decide_reach %i
decide_margin: select -assert-count 1 t:$check r:FLAVOR=assert %i
decide: select -assert-count 4 t:$check r:FLAVOR=assert %i c:fit_* %i
decide: select -assert-count 4 t:$check r:FLAVOR=assert %i
run: select -assert-count 6 c:fit_*
run: select -assert-count 4 c:lemma_*
decide_reach: select -assert-count 1 c:reach_*
run_reach: select -assert-count 1 c:reach_*
keeps: select -assert-count 2 c:u_props.fit_*
start: select -assert-count 1 c:u_props.fit_*
unfit: select -assert-count 1 c:u_props.fit_*
counts: select -assert-count 1 c:u_props.fit_*
counts: select -assert-count 15 c:u_props.lemma_*
reach: select -assert-count 1 c:u_props.reach_*

[files]
rtl rtl
dv/formal dv/formal
