# Every cell is free or in exactly one packet: make formal runs every task
[tasks]
offer writer
one_packet writer
events writer
ingress
reach writer
reach_recycle writer

[options]
mode bmc
offer: depth 27
one_packet: depth 19
events: depth 16
ingress: depth 16
reach: depth 14
reach_recycle: depth 30
reach: expect fail
reach_recycle: expect fail
timeout 1800

[engines]
# The offer and returned-cell tasks run bmc3 on CaDiCaL, which takes about half
# the processor time of the default solver on them. The events task was slower
# on CaDiCaL and on Glucose, and one_packet gained less than a quarter.
offer: abc bmc3 -c
reach_recycle: abc bmc3 -c
one_packet: abc bmc3
events: abc bmc3
ingress: abc bmc3
reach: abc bmc3

[script]
writer: read_slang -DUTM_SMALL -DUTM_FORMAL_CELLS -DUTM_FORMAL_REACH -DUTM_FORMAL_CELL_SOURCE -DUTM_FORMAL_FREE_ADMIT -DUTM_FORMAL_FREE_SCHED -DUTM_FORMAL_FREE_DEQ -F dv/formal/utm_formal.f --top utm_formal_top
ingress: read_slang -DUTM_SMALL -DUTM_FORMAL_CELLS -DUTM_FORMAL_FREE_ADMIT -DUTM_FORMAL_FREE_SCHED -F dv/formal/utm_formal.f --top utm_formal_top
prep -top utm_formal_top
# Memories are mapped here so that reads past the end of a short FIFO get
# witness names, and bracketed names are hidden so that traces replay.
memory_map -formal
rename -hide w:*\[*\]
opt_clean
offer: chformal -assert -remove t:$check c:u_props.cells_offer_free %d
one_packet: chformal -assert -remove t:$check c:u_props.cells_in_one_packet %d
events: chformal -assert -remove c:u_props.cells_offer_free c:u_props.cells_in_one_packet c:u_props.reach_*
reach: chformal -assert -remove t:$check c:u_props.reach_cells %d
reach_recycle: chformal -assert -remove t:$check c:u_props.reach_recycle %d
# Each task must keep exactly the assertions it names
offer: select -assert-count 1 c:u_props.cells_*
one_packet: select -assert-count 1 c:u_props.cells_*
events: select -assert-count 11 c:u_props.cells_*
ingress: select -assert-count 13 c:u_props.cells_*
reach: select -assert-count 1 c:u_props.reach_*
reach_recycle: select -assert-count 1 c:u_props.reach_*

[files]
rtl rtl
dv/formal dv/formal
