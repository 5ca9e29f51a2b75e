// Register unit testbench sources, paths relative to this list (read with -F)
../../../rtl/utm_pkg.sv
../../../rtl/utm_cfg_if.sv
../../../rtl/utm_stat_if.sv
../../../rtl/utm_qstate_if.sv
../../../rtl/utm_class_if.sv
../../../rtl/utm_stat_counter.sv
../../../rtl/utm_regs_counters.sv
../../../rtl/utm_regs_config.sv
../../../rtl/utm_regs.sv
../../sva/utm_stat_counter_sva.sv
../../sva/utm_regs_sva.sv
tb_regs.sv
