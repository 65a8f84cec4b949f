// Low channel arbiter testbench
rtl/pb_pkg.sv
rtl/stream/pb_low_arb.sv
dv/stream/tb_pb_low_arb.sv
