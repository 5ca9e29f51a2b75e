// Top-level testbench at the formal size, paths relative to this list (read with -F)
+define+UTM_SMALL
-F tb.f
