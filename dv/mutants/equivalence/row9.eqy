# Row 9: the counter sample loads a carry of one for offsets 0x18 and 0x1C of a
# queue's counter block. Those offsets decode as no counter, so the access ends
# with PSLVERR and the sample is never read, and every counter access samples
# again before its read data and the holding register are loaded. We leave the
# access state, the decode and the sampled carry unmatched, so the proof follows
# them to those registers. Run by run.py in the row's folder, where gold/ holds
# rtl/ and rtl/ the faulty copy.
#
# We try the sat strategy first, a single yosys run that closes a small
# partition for about a tenth of the processor time of an sby run. What sat
# leaves unknown within its depth and time limit goes on to the sby strategy,
# and a failure found by either ends the proof. The access and counter-block
# registers named below cost sat more than sby, so they go straight to sby.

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

[strategy sat]
use sat
depth 2
timeout 2
noapply utm_regs.access_data
noapply utm_regs.access_error
noapply utm_regs.access_mask
noapply utm_regs.access_write
noapply utm_regs.class_index
noapply utm_regs.class_reg
noapply utm_regs.class_sample
noapply utm_regs.counter_high
noapply utm_regs.counter_queue
noapply utm_regs.counter_sample_high
noapply utm_regs.counter_sample_low
noapply utm_regs.error_response
noapply utm_regs.global_reg
noapply utm_regs.global_sample
noapply utm_regs.hit_class
noapply utm_regs.hit_global
noapply utm_regs.hit_queue
noapply utm_regs.holding
noapply utm_regs.pready
noapply utm_regs.queue_index
noapply utm_regs.queue_sample
noapply utm_regs.rdata
noapply utm_regs.u_counters.qstate.cell_count
noapply utm_regs.u_counters.qstate.head
noapply utm_regs.u_counters.qstate.head_length
noapply utm_regs.u_counters.qstate.pkt_count
noapply utm_regs.u_counters.qstate.tail
noapply utm_regs.u_counters.qstate.tail_length
noapply utm_regs.write_ok

[strategy sby]
use sby
engine abc pdr
