# No packet lost, duplicated or reordered within its queue: make formal runs every task
[tasks]
queues writer
rules writer
count alone
egress port
egress_user port
reach_queues writer
reach_egress port
reach_count alone
reach_rules writer

[options]
count: mode prove
count: depth 4
~count: mode bmc
queues: depth 16
rules: depth 16
egress: depth 24
egress_user: depth 28
reach_queues: depth 16
reach_egress: depth 25
reach_count: depth 31
reach_rules: depth 16
reach_queues: expect fail
reach_egress: expect fail
reach_count: expect fail
reach_rules: expect fail
timeout 1800

[engines]
count: smtbmc yices
~count: abc bmc3

[script]
writer: read_slang -DUTM_SMALL -DUTM_FORMAL_ORDER -DUTM_FORMAL_REACH -DUTM_FORMAL_CELL_SOURCE -DUTM_FORMAL_FREE_ADMIT -DUTM_FORMAL_FREE_SCHED -DUTM_FORMAL_FREE_DEQ -F dv/formal/utm_formal.f --top utm_formal_top
# The count tasks run the queue manager alone, with free requests around it.
alone: read_slang -DUTM_SMALL -DUTM_FORMAL_ORDER -F dv/formal/utm_formal.f --top utm_formal_qmgr
port: read_slang -DUTM_SMALL -DUTM_FORMAL_EGRESS -DUTM_FORMAL_REACH -DUTM_FORMAL_FREE_ADMIT -DUTM_FORMAL_FREE_SCHED -F dv/formal/utm_formal.f --top utm_formal_top
writer: prep -top utm_formal_top
port: prep -top utm_formal_top
alone: prep -top utm_formal_qmgr
# Memories are mapped here so that reads past the end of a short FIFO get
# witness names, and bracketed names are hidden so that traces replay.
memory_map -formal
rename -hide w:*\[*\]
opt_clean
queues: chformal -assert -remove c:u_props.order_count_match c:u_props.order_list_rules c:u_props.reach_*
rules: chformal -assert -remove t:$check c:u_props.order_list_rules %d
count: chformal -assert -remove t:$check c:u_props.order_count_match c:lemma_held %u %d
egress: chformal -assert -remove c:u_props.order_egress_user c:u_props.reach_*
egress_user: chformal -assert -remove t:$check c:u_props.order_egress_user %d
reach_queues: chformal -assert -remove t:$check c:u_props.reach_order %d
reach_egress: chformal -assert -remove t:$check c:u_props.reach_egress %d
reach_count: chformal -assert -remove t:$check c:reach_full_queue %d
reach_rules: chformal -assert -remove t:$check c:u_props.reach_pop_behind_unlink %d
# Each task must keep exactly the assertions it names
queues: select -assert-count 5 c:u_props.order_*
rules: select -assert-count 1 c:u_props.order_*
count: select -assert-count 1 c:u_props.order_*
count: select -assert-count 1 c:lemma_*
egress: select -assert-count 4 c:u_props.order_*
egress_user: select -assert-count 1 c:u_props.order_*
reach_queues: select -assert-count 1 c:u_props.reach_*
reach_egress: select -assert-count 1 c:u_props.reach_*
reach_count: select -assert-count 1 c:reach_*
reach_rules: select -assert-count 1 c:u_props.reach_*

[files]
rtl rtl
dv/formal dv/formal
