# Row 27: the next-field write to the old tail carries prev_length all ones
# instead of zero. That write goes out with the next-field mask, so the field
# never reaches the descriptor RAM and never leaves the write queue's merge. We
# leave every net that carries the write's data or mask unmatched, so the proof
# follows them through the write queue into the RAM words and the forwarded
# data. The proof runs at the formal size, where the descriptor RAM is flops,
# because at full size the RAM is made of macros whose data inputs would differ
# in the masked bits. Run by run.py in the row's folder, where gold/ holds rtl/
# and rtl/ the faulty copy.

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

[strategy sby]
use sby
engine abc pdr
