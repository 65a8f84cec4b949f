// Fabric interface and writeback buffer
rtl/pb_pkg.sv
-f rtl/common/common.f
rtl/top/pb_fabric_pkg.sv
rtl/top/pb_wb_buffer.sv
rtl/top/pb_fabric_if.sv
