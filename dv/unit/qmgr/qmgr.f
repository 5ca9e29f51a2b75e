// Unit testbench of the buffer and queue managers, full size
-F ../../../rtl/sim_macros.f
../../../rtl/utm_pkg.sv
../../../rtl/utm_cell_if.sv
../../../rtl/utm_class_if.sv
../../../rtl/utm_linkrd_if.sv
../../../rtl/utm_pkt_if.sv
../../../rtl/utm_pop_if.sv
../../../rtl/utm_qlink_if.sv
../../../rtl/utm_qstate_if.sv
../../../rtl/utm_splice_if.sv
../../../rtl/utm_unlink_if.sv
../../../rtl/utm_ram_1r1w.sv
../../../rtl/utm_bufmgr.sv
../../../rtl/utm_qmgr_wbuf.sv
../../../rtl/utm_qmgr.sv
../../sva/utm_bufmgr_sva.sv
../../sva/utm_qmgr_sva.sv
qmgr_tb_pkg.sv
qmgr_unit.sv
tb_qmgr.sv
