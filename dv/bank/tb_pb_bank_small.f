// Bank testbench, reduced build
+define+PB_CFG_SMALL
-f dv/bank/tb_pb_bank.f
