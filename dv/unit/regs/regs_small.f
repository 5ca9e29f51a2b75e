// Register unit testbench at the formal size (read with -F)
+define+UTM_SMALL
-F regs_sources.f
utm_regs_header_small.c
