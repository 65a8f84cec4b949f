-f dv/macros/macros.f
-f rtl/top/fabric.f
dv/fabric/tb_pb_fabric_if.sv
