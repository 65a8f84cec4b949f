// Top-level testbench, full build
-f rtl/pb_l2_full.f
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
dv/top/pb_l2_bank_monitor.sv
dv/top/tb_pb_l2.sv
