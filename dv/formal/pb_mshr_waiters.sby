[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS pb_pkg.sv pb_secded_pkg.sv pb_rr_arb.sv pb_fifo.sv pb_bank_pkg.sv pb_mshr_entry.sv pb_mshr.sv pb_mshr_formal.sv --top pb_mshr_formal
prep -top pb_mshr_formal

[files]
rtl/pb_pkg.sv
rtl/common/pb_secded_pkg.sv
rtl/common/pb_rr_arb.sv
rtl/common/pb_fifo.sv
rtl/bank/pb_bank_pkg.sv
rtl/bank/pb_mshr_entry.sv
rtl/bank/pb_mshr.sv
dv/formal/pb_mshr_formal.sv
