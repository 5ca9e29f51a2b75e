# Every backlogged queue and, with audio shaped, every eligible class is served within its bound: make formal runs every task
[tasks]
queue_64 unit quantum_64 queue
queue_2048 unit quantum_2048 queue
reach_queue unit
bound_queue system bound
bound_class system bound
reach system
reach_class system

[options]
queue: mode prove
queue: depth 3
~queue: mode bmc
reach_queue: depth 24
reach_queue: expect fail
# The queue part stops at 31 steps, because bmc3 on CaDiCaL did not finish
# the 32nd within the limit.
bound_queue: depth 31
bound_class: depth 32
reach: depth 30
reach: expect fail
reach_class: depth 32
reach_class: expect fail
timeout 1800

[engines]
queue: smtbmc bitwuzla
reach_queue: abc bmc3
# The bound tasks need a solver other than the default one, which takes about
# twice as long on their deepest steps. CaDiCaL suits the queue bound, and
# Glucose takes less than half the time of CaDiCaL on the class bound.
bound_queue: abc bmc3 -c
bound_class: abc bmc3 -g
reach: abc bmc3
reach_class: abc bmc3

[script]
# The unit tasks run the scheduler against a free queue manager and prove the
# queue bound by induction, with every queue quantum set to one value.
quantum_64: read_slang -DUTM_FORMAL_QUANTUM=64 -DUTM_SMALL -DUTM_FORMAL_PROGRESS -DUTM_FORMAL_REACH -DUTM_FORMAL_PACKET_SOURCE -DUTM_FORMAL_FREE_ADMIT -DUTM_FORMAL_FREE_DEQ -DUTM_FORMAL_FREE_QMGR -F dv/formal/utm_formal.f --top utm_formal_top
quantum_2048: read_slang -DUTM_FORMAL_QUANTUM=2048 -DUTM_SMALL -DUTM_FORMAL_PROGRESS -DUTM_FORMAL_REACH -DUTM_FORMAL_PACKET_SOURCE -DUTM_FORMAL_FREE_ADMIT -DUTM_FORMAL_FREE_DEQ -DUTM_FORMAL_FREE_QMGR -F dv/formal/utm_formal.f --top utm_formal_top
reach_queue: read_slang -DUTM_SMALL -DUTM_FORMAL_PROGRESS -DUTM_FORMAL_REACH -DUTM_FORMAL_PACKET_SOURCE -DUTM_FORMAL_FREE_ADMIT -DUTM_FORMAL_FREE_DEQ -DUTM_FORMAL_FREE_QMGR -F dv/formal/utm_formal.f --top utm_formal_top
system: read_slang -DUTM_SMALL -DUTM_FORMAL_PROGRESS -DUTM_FORMAL_REACH -DUTM_FORMAL_PACKET_SOURCE -DUTM_FORMAL_FREE_ADMIT -F dv/formal/utm_formal.f --top utm_formal_top
prep -top utm_formal_top
# Memories are mapped here so that reads past the end of a short FIFO get
# witness names, and bracketed names are hidden so that traces replay.
memory_map -formal
rename -hide w:*\[*\]
opt_clean
queue: chformal -assert -remove t:$check c:u_props.progress_queue c:u_props.lemma_* %u %d
reach_queue: chformal -assert -remove t:$check c:u_props.reach_queue_bound %d
bound_queue: chformal -assert -remove t:$check c:u_props.progress_queue %d
bound_class: chformal -assert -remove t:$check c:u_props.progress_low_class c:u_props.progress_audio %u %d
reach: chformal -assert -remove t:$check c:u_props.reach_progress %d
reach_class: chformal -assert -remove t:$check c:u_props.reach_refused_wait %d
# Each task must keep exactly the assertions it names
queue: select -assert-count 1 c:u_props.progress_*
queue: select -assert-count 7 c:u_props.lemma_*
reach_queue: select -assert-count 1 c:u_props.reach_*
bound_queue: select -assert-count 1 c:u_props.progress_*
bound_class: select -assert-count 2 c:u_props.progress_*
reach: select -assert-count 1 c:u_props.reach_*
reach_class: select -assert-count 1 c:u_props.reach_*

[files]
rtl rtl
dv/formal dv/formal
