// Reset-default test at the full size (read with -F)
-F ../../../rtl/sim_macros.f
-F ../../../rtl/utm_top.f
tb_reset_defaults.sv
