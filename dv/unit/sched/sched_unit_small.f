// Scheduler unit testbench at the formal size, paths relative to this list (read with -F)
+define+UTM_SMALL
-F sched_unit.f
