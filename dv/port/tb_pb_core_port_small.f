+define+PB_CFG_SMALL
-f dv/port/tb_pb_core_port.f
