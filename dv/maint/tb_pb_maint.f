// Maintenance engine testbench, full build
-f rtl/top/maint.f
dv/maint/tb_pb_maint.sv
