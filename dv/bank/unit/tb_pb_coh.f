// Coherence tracker smoke test
rtl/pb_pkg.sv
rtl/common/pb_secded_pkg.sv
rtl/common/pb_rr_arb.sv
rtl/bank/pb_bank_pkg.sv
rtl/bank/pb_coh.sv
dv/bank/unit/tb_pb_coh.sv
