[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS pb_pkg.sv pb_rr_arb.sv pb_lru.sv pb_svb_data_blackbox.sv pb_svb.sv pb_svb_formal.sv --top pb_svb_formal
prep -top pb_svb_formal

[files]
rtl/pb_pkg.sv
rtl/common/pb_rr_arb.sv
rtl/common/pb_lru.sv
dv/formal/pb_svb_data_blackbox.sv
rtl/stream/pb_svb.sv
dv/formal/pb_svb_formal.sv
