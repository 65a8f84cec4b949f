[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS pb_pkg.sv pb_secded_pkg.sv pb_bank_pkg.sv pb_bank_lane.sv pb_bank_lane_formal.sv --top pb_bank_lane_formal
prep -top pb_bank_lane_formal

[files]
rtl/pb_pkg.sv
rtl/common/pb_secded_pkg.sv
rtl/bank/pb_bank_pkg.sv
rtl/bank/pb_bank_lane.sv
dv/formal/pb_bank_lane_formal.sv
