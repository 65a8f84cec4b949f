rtl/pb_pkg.sv
-f rtl/common/common.f
-f dv/macros/macros.f
rtl/bank/pb_bank_pkg.sv
rtl/bank/pb_data_ram.sv
rtl/bank/pb_data_pipe.sv
dv/bank/unit/tb_pb_data_pipe.sv
