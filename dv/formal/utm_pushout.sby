# Pushout evicts only linked packets of strictly lower lossy classes: make formal runs every task
[tasks]
classes
apart
reach

[options]
mode bmc
classes: depth 42
apart: depth 26
reach: depth 24
reach: expect fail
timeout 1800

[engines]
abc bmc3

[script]
read_slang -DUTM_SMALL -DUTM_FORMAL_PUSHOUT -DUTM_FORMAL_ORDER -DUTM_FORMAL_REACH -DUTM_FORMAL_PACKET_SOURCE -DUTM_FORMAL_FREE_SCHED -DUTM_FORMAL_FREE_DEQ -F dv/formal/utm_formal.f --top utm_formal_top
prep -top utm_formal_top
# Memories are mapped here so that reads past the end of a short FIFO get
# witness names, and bracketed names are hidden so that traces replay.
memory_map -formal
rename -hide w:*\[*\]
opt_clean
classes: chformal -assert -remove t:$check c:u_props.pushout_arrival_mode c:u_props.pushout_unlink_in_run %u c:u_props.pushout_victim_lower %u c:u_props.pushout_victim_lossy %u %d
apart: chformal -assert -remove t:$check c:u_props.pushout_victim_not_writing c:u_props.pushout_victim_not_reading %u c:u_props.pushout_victim_queued %u %d
reach: chformal -assert -remove t:$check c:u_props.reach_pushout %d
# Each task must keep exactly the assertions it names
classes: select -assert-count 4 c:u_props.pushout_*
apart: select -assert-count 3 c:u_props.pushout_*
reach: select -assert-count 1 c:u_props.reach_*

[files]
rtl rtl
dv/formal dv/formal
