// Streaming units
rtl/stream/pb_stream_pkg.sv
rtl/stream/pb_stream_lookup.sv
rtl/stream/pb_stream_recent.sv
rtl/stream/pb_stream_check.sv
rtl/stream/pb_stream.sv
rtl/stream/pb_stream_engine.sv
rtl/stream/pb_svb_data.sv
rtl/stream/pb_svb.sv
rtl/stream/pb_log_pkg.sv
rtl/stream/pb_log_writer.sv
rtl/stream/pb_low_arb.sv
