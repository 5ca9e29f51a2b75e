# Row 2: ready_class resets to all ones instead of zero. ready_valid resets low,
# so no pop can be chosen in the first cycle after reset, and that cycle loads
# ready_class again. We leave the nets that can differ unmatched, so the proof
# follows them to the registers of the chosen pop. Run by run.py in the row's
# folder, where gold/ holds rtl/ and rtl/ the faulty copy.
#
# We try the sat strategy first, a single yosys run that closes a small
# partition for about a tenth of the processor time of an sby run. What sat
# leaves unknown within its depth and time limit goes on to the sby strategy,
# and a failure found by either ends the proof.

[gold]
read_slang --best-effort-hierarchy --allow-toplevel-iface-ports -F gold/utm_top.f --top utm_sched
hierarchy -top utm_sched
blackbox utm_sched_bucket* utm_sched_queues* utm_sched_rr*
flatten
prep -top utm_sched

[gate]
read_slang --best-effort-hierarchy --allow-toplevel-iface-ports -F rtl/utm_top.f --top utm_sched
hierarchy -top utm_sched
blackbox utm_sched_bucket* utm_sched_queues* utm_sched_rr*
flatten
prep -top utm_sched

[match utm_sched]
gold-nomatch ready_class
gate-nomatch ready_class
gold-nomatch ready_valid
gate-nomatch ready_valid
gold-nomatch go
gate-nomatch go

[collect *]
join *

[strategy sat]
use sat
depth 2
timeout 2

[strategy sby]
use sby
engine abc pdr
