// Register unit testbench at full size (read with -F)
-F regs_sources.f
utm_regs_header.c
