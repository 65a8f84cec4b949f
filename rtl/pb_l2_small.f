// Small build, 2 banks of 256 sets
+define+PB_CFG_SMALL
rtl/pb_pkg.sv
-f rtl/common/common.f
rtl/top/pb_regs_map.sv
rtl/top/pb_regs_counters.sv
rtl/top/pb_regs_errlog.sv
rtl/top/pb_regs.sv
rtl/top/pb_maint.sv
rtl/top/pb_fabric_pkg.sv
rtl/top/pb_wb_buffer.sv
rtl/top/pb_fabric_if.sv
rtl/top/pb_port_pkg.sv
rtl/top/pb_port_credit.sv
rtl/top/pb_port_fetch.sv
rtl/top/pb_port_data.sv
rtl/top/pb_port_iside_queue.sv
rtl/top/pb_port_snoop.sv
rtl/top/pb_core_port.sv
rtl/top/pb_xbar_pick.sv
rtl/top/pb_xbar_lane.sv
rtl/top/pb_xbar.sv
