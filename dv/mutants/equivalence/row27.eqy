# Row 27: the next-field write to the old tail carries prev_length all ones
# instead of zero. That write goes out with the next-field mask, so the field
# never reaches the descriptor RAM and never leaves the write queue's merge. We
# leave every net that carries the write's data or mask unmatched, so the proof
# follows them through the write queue into the RAM words and the forwarded
# data. The proof runs at the formal size, where the descriptor RAM is flops,
# because at full size the RAM is made of macros whose data inputs would differ
# in the masked bits. Run by run.py in the row's folder, where gold/ holds rtl/
# and rtl/ the faulty copy.
#
# We try the sat strategy first, a single yosys run that closes a small
# partition for about a tenth of the processor time of an sby run. What sat
# leaves unknown within its depth and time limit goes on to the sby strategy,
# and a failure found by either ends the proof. The descriptor RAM words and the
# forwarded data named below need a deeper induction than sat's, so they go
# straight to sby.

[gold]
read_slang -D UTM_SMALL --allow-toplevel-iface-ports -F gold/utm_top.f --top utm_qmgr
prep -top utm_qmgr
memory_map
opt_clean

[gate]
read_slang -D UTM_SMALL --allow-toplevel-iface-ports -F rtl/utm_top.f --top utm_qmgr
prep -top utm_qmgr
memory_map
opt_clean

[match utm_qmgr]
gold-nomatch update*
gate-nomatch update*
gold-nomatch write_data*
gate-nomatch write_data*
gold-nomatch write_mask*
gate-nomatch write_mask*
gold-nomatch ram_wr_data*
gate-nomatch ram_wr_data*
gold-nomatch ram_wr_mask*
gate-nomatch ram_wr_mask*
gold-nomatch u_wbuf.push_data*
gate-nomatch u_wbuf.push_data*
gold-nomatch u_wbuf.push_mask*
gate-nomatch u_wbuf.push_mask*
gold-nomatch u_wbuf.entry_data*
gate-nomatch u_wbuf.entry_data*
gold-nomatch u_wbuf.entry_mask*
gate-nomatch u_wbuf.entry_mask*
gold-nomatch u_wbuf.ram_wr_data*
gate-nomatch u_wbuf.ram_wr_data*
gold-nomatch u_wbuf.ram_wr_mask*
gate-nomatch u_wbuf.ram_wr_mask*
gold-nomatch u_desc_ram.wr_data*
gate-nomatch u_desc_ram.wr_data*
gold-nomatch u_desc_ram.wr_mask*
gate-nomatch u_desc_ram.wr_mask*

[collect *]
join *

[strategy sat]
use sat
depth 2
timeout 2
noapply utm_qmgr.forward_data
noapply utm_qmgr.forward_mask
noapply utm_qmgr.u_desc_ram.g_flops.mem.0
noapply utm_qmgr.u_desc_ram.g_flops.mem.1
noapply utm_qmgr.u_desc_ram.g_flops.mem.10
noapply utm_qmgr.u_desc_ram.g_flops.mem.11
noapply utm_qmgr.u_desc_ram.g_flops.mem.12
noapply utm_qmgr.u_desc_ram.g_flops.mem.13
noapply utm_qmgr.u_desc_ram.g_flops.mem.14
noapply utm_qmgr.u_desc_ram.g_flops.mem.15
noapply utm_qmgr.u_desc_ram.g_flops.mem.2
noapply utm_qmgr.u_desc_ram.g_flops.mem.3
noapply utm_qmgr.u_desc_ram.g_flops.mem.4
noapply utm_qmgr.u_desc_ram.g_flops.mem.5
noapply utm_qmgr.u_desc_ram.g_flops.mem.6
noapply utm_qmgr.u_desc_ram.g_flops.mem.7
noapply utm_qmgr.u_desc_ram.g_flops.mem.8
noapply utm_qmgr.u_desc_ram.g_flops.mem.9

[strategy sby]
use sby
engine abc pdr
