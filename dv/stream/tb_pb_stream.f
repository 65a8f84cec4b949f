// Streaming pair testbench
rtl/pb_pkg.sv
-f rtl/common/common.f
-f dv/macros/macros.f
-f rtl/stream/stream.f
dv/formal/pb_svb_end_once_sva.sv
dv/stream/pb_stream_tb_pkg.sv
dv/stream/tb_pb_stream.sv
