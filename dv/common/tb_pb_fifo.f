rtl/common/pb_fifo.sv
dv/formal/pb_fifo_order_sva.sv
dv/common/tb_pb_fifo.sv
