// Top-level testbench around a netlist of utm_top, paths relative to this list (read with -F).
// The netlist and the cell models come on the command line. The RTL units and the bound
// checkers stay out, because the checkers bind into RTL module names.
../../rtl/utm_pkg.sv
../../rtl/macro/fakeregfile_128x64.sv
../tb/utm_tb_if.sv
../tb/utm_tb_pkg.sv
../tb/utm_tb_env.sv
../tb/utm_tb_storm_egress.sv
../tb/utm_tb_storm_exhaust.sv
../tb/utm_tb_tests.sv
../tb/utm_tb_settle_test.sv
../tb/utm_tb_spec_tests.sv
../tb/utm_tb_link_tests.sv
../tb/utm_tb_capacity_tests.sv
../tb/utm_tb_progress_tests.sv
../tb/utm_tb_promise_tests.sv
../tb/tb_top.sv
