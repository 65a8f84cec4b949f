rtl/common/pb_lru.sv
dv/common/tb_pb_lru.sv
