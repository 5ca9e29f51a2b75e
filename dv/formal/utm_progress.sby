# With audio shaped, every eligible class is served within its bound: make formal runs every task
[tasks]
bound
reach

[options]
mode bmc
bound: depth 32
reach: depth 30
reach: expect fail
timeout 840

[engines]
abc bmc3

[script]
read_slang -DUTM_SMALL -DUTM_FORMAL_PROGRESS -DUTM_FORMAL_REACH -DUTM_FORMAL_PACKET_SOURCE -DUTM_FORMAL_FREE_ADMIT -F dv/formal/utm_formal.f --top utm_formal_top
prep -top utm_formal_top
# Memories are mapped here so that reads past the end of a short FIFO get
# witness names, and bracketed names are hidden so that traces replay.
memory_map -formal
rename -hide w:*\[*\]
opt_clean
bound: chformal -assert -remove c:u_props.reach_*
reach: chformal -assert -remove t:$check c:u_props.reach_progress %d
# Each task must keep exactly the assertions it names
bound: select -assert-count 2 c:u_props.progress_*
reach: select -assert-count 1 c:u_props.reach_*

[files]
rtl rtl
dv/formal dv/formal
