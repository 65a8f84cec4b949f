// Streaming pair testbench
rtl/pb_pkg.sv
-f rtl/common/common.f
-f dv/macros/macros.f
-f rtl/stream/stream.f
dv/stream/pb_stream_tb_pkg.sv
dv/stream/tb_pb_stream.sv
