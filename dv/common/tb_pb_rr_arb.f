rtl/common/pb_rr_arb.sv
dv/common/tb_pb_rr_arb.sv
