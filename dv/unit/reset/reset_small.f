// Reset-default test at the formal size (read with -F)
+define+UTM_SMALL
-F ../../../rtl/sim_macros.f
-F ../../../rtl/utm_top.f
tb_reset_defaults.sv
