+define+PB_CFG_SMALL
-f dv/fabric/tb_pb_fabric_if.f
