[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS pb_pkg.sv pb_secded_pkg.sv pb_rr_arb.sv pb_bank_pkg.sv pb_tag_victim.sv pb_tag_core_op.sv pb_tag_complete.sv pb_tag_decide.sv pb_coh.sv pb_coh_formal.sv --top pb_coh_formal
prep -top pb_coh_formal
setundef -zero -init

[files]
rtl/pb_pkg.sv
rtl/common/pb_secded_pkg.sv
rtl/common/pb_rr_arb.sv
rtl/bank/pb_bank_pkg.sv
rtl/bank/pb_tag_victim.sv
rtl/bank/pb_tag_core_op.sv
rtl/bank/pb_tag_complete.sv
rtl/bank/pb_tag_decide.sv
rtl/bank/pb_coh.sv
dv/formal/pb_coh_formal.sv
