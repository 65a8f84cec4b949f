[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS pb_fifo.sv pb_fifo_formal.sv --top pb_fifo_formal
prep -top pb_fifo_formal

[files]
rtl/common/pb_fifo.sv
dv/formal/pb_fifo_formal.sv
