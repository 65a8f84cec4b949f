// Maintenance engine testbench, reduced build
+define+PB_CFG_SMALL
-f dv/maint/tb_pb_maint.f
