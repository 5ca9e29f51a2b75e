# Timing constraints of utm_top, in picoseconds

set clock_period 2222
set input_max [expr {0.2 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.2 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
set inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The reset reaches every control register and has no buffer tree until
# placement builds one, so before placement we time data pins only. The
# layout takes this exception back ahead of clock tree synthesis
# (reset_timing.tcl), and rst_n is timed and repaired from there to sign-off.
set_false_path -from [get_ports rst_n]
