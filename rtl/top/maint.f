// Maintenance engine
rtl/pb_pkg.sv
-f rtl/common/common.f
rtl/top/pb_maint.sv
