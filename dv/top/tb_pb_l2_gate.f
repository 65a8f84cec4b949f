// Top-level testbench on the small build's netlist, given with the cell models as pb_l2_top_netlist
+define+PB_CFG_SMALL
+define+PB_GATE_LEVEL
rtl/pb_pkg.sv
rtl/top/pb_fabric_pkg.sv
rtl/common/pb_secded_pkg.sv
rtl/common/pb_ram_pkg.sv
rtl/top/pb_regs_map.sv
-f dv/macros/macros.f
+incdir+dv/top
dv/top/pb_l2_core_if.sv
dv/top/pb_l2_fab_if.sv
dv/top/pb_l2_apb_if.sv
dv/top/pb_l2_stream_if.sv
dv/top/pb_l2_core_checker.sv
dv/top/pb_l2_fab_checker.sv
dv/top/pb_l2_apb_checker.sv
dv/top/pb_top_tb_pkg.sv
dv/top/pb_l2_top_shell.sv
dv/top/tb_pb_l2.sv
dv/top/tb_pb_l2_gate.sv
