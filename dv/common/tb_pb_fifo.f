rtl/common/pb_fifo.sv
dv/common/tb_pb_fifo.sv
