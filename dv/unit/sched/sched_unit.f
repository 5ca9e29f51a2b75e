// Scheduler unit testbench, paths relative to this list (read with -F)
../../../rtl/utm_pkg.sv
../../../rtl/utm_next_if.sv
../../../rtl/utm_pop_if.sv
../../../rtl/utm_qstate_if.sv
../../../rtl/utm_class_if.sv
../../../rtl/utm_cfg_if.sv
../../../rtl/utm_sched_rr.sv
../../../rtl/utm_sched_bucket.sv
../../../rtl/utm_sched_queues.sv
../../../rtl/utm_sched.sv
../../sva/utm_sched_sva.sv
sched_model_pkg.sv
sched_tb.sv
