rtl/common/pb_secded_pkg.sv
rtl/common/pb_secded_enc.sv
rtl/common/pb_secded_dec.sv
dv/common/tb_pb_secded.sv
