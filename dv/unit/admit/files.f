// Admission and pushout unit testbench, paths relative to this list (read with -F)
../../../rtl/utm_pkg.sv
../../../rtl/utm_adm_if.sv
../../../rtl/utm_cfg_if.sv
../../../rtl/utm_class_if.sv
../../../rtl/utm_credit_if.sv
../../../rtl/utm_po_if.sv
../../../rtl/utm_qstate_if.sv
../../../rtl/utm_splice_if.sv
../../../rtl/utm_stat_if.sv
../../../rtl/utm_unlink_if.sv
../../../rtl/utm_admit_counters.sv
../../../rtl/utm_admit.sv
../../../rtl/utm_pushout.sv
../../sva/utm_admit_sva.sv
../../sva/utm_pushout_sva.sv
admit_model_pkg.sv
tb.sv
