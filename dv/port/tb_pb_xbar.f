-f rtl/top/port.f
dv/port/tb_pb_xbar.sv
