// Top-level testbench and the design under test, paths relative to this list (read with -F)
-F ../../rtl/sim_macros.f
-F ../../rtl/utm_top.f
-F ../sva.f
-F ../formal/utm_formal_sva.f
utm_tb_if.sv
utm_tb_pkg.sv
utm_tb_env.sv
utm_tb_storm_egress.sv
utm_tb_storm_exhaust.sv
utm_tb_tests.sv
utm_tb_settle_test.sv
utm_tb_spec_tests.sv
utm_tb_link_tests.sv
utm_tb_capacity_tests.sv
utm_tb_progress_tests.sv
utm_tb_promise_tests.sv
utm_tb_walk_cover.sv
utm_tb_storm_monitor.sv
tb_top.sv
