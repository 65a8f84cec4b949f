+define+PB_CFG_SMALL
-f dv/port/tb_pb_xbar.f
