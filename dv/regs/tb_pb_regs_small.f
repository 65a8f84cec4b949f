+define+PB_CFG_SMALL
-f dv/regs/tb_pb_regs.f
