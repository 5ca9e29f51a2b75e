// Admission and pushout unit testbench at the formal size (read with -F)
+define+UTM_SMALL
-F files.f
