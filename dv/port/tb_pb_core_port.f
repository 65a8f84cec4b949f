-f dv/macros/macros.f
-f rtl/top/port.f
dv/port/tb_pb_core_port.sv
