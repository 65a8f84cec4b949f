rtl/pb_pkg.sv
-f rtl/common/common.f
-f dv/macros/macros.f
rtl/bank/pb_bank_pkg.sv
rtl/bank/pb_mshr_entry.sv
rtl/bank/pb_mshr.sv
dv/formal/pb_mshr_waiters_sva.sv
dv/bank/unit/tb_pb_mshr.sv
