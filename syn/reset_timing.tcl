# Placement has buffered rst_n by the time the clock tree is built, so from
# here on its paths are timed and repaired like any other input
unset_path_exceptions -from [get_ports rst_n]
