// Unit testbench of the buffer and queue managers, formal size
+define+UTM_SMALL
-F qmgr.f
