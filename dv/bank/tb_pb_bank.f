// Bank testbench, full build
-f rtl/bank/bank.f
-f dv/macros/macros.f
+incdir+dv/bank
dv/formal/pb_coh_owner_sva.sv
dv/formal/pb_mshr_waiters_sva.sv
dv/formal/pb_tag_pipe_victim_sva.sv
dv/bank/pb_bank_tb_if.sv
dv/bank/pb_bank_tb_pkg.sv
dv/bank/tb_pb_bank.sv
