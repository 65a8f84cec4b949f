// Tag pipeline smoke test
-f dv/macros/macros.f
rtl/pb_pkg.sv
rtl/common/pb_secded_pkg.sv
rtl/common/pb_secded_enc.sv
rtl/common/pb_secded_dec.sv
rtl/common/pb_ram_pkg.sv
rtl/common/pb_ram_rows.sv
rtl/common/pb_ram_held.sv
rtl/common/pb_ram_1r1w.sv
rtl/bank/pb_bank_pkg.sv
rtl/bank/pb_tag_ram.sv
rtl/bank/pb_tag_victim.sv
rtl/bank/pb_tag_core_op.sv
rtl/bank/pb_tag_complete.sv
rtl/bank/pb_tag_decide.sv
rtl/bank/pb_tag_pipe.sv
dv/formal/pb_coh_owner_sva.sv
dv/bank/unit/tb_pb_tag_pipe.sv
