// Core ports and crossbar
rtl/pb_pkg.sv
-f rtl/common/common.f
rtl/top/pb_port_pkg.sv
rtl/top/pb_port_credit.sv
rtl/top/pb_port_fetch.sv
rtl/top/pb_port_data.sv
rtl/top/pb_port_iside_queue.sv
rtl/top/pb_port_snoop.sv
rtl/top/pb_core_port.sv
rtl/top/pb_xbar_lane.sv
rtl/top/pb_xbar_pick.sv
rtl/top/pb_xbar.sv
