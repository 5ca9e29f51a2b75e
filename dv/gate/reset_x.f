// Reset from unknown state around a netlist of utm_top, paths relative to this list (read with -F).
// The netlist and the cell models come on the command line.
../../rtl/macro/fakeregfile_128x64.sv
tb_reset_x.sv
