// Simulation models of the platform macros, paths relative to this list (read with -F)
macro/fakeregfile_128x64.sv
