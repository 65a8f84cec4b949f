rtl/pb_pkg.sv
rtl/top/pb_fabric_pkg.sv
rtl/top/pb_regs_map.sv
rtl/top/pb_regs_counters.sv
rtl/top/pb_regs_errlog.sv
rtl/top/pb_regs.sv
dv/regs/tb_pb_regs_apb.sv
dv/regs/tb_pb_regs.sv
