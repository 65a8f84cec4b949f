[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS pb_pkg.sv pb_secded_pkg.sv pb_secded_free.sv pb_rr_arb.sv pb_bank_pkg.sv pb_tag_ram_free.sv pb_tag_victim.sv pb_tag_core_op.sv pb_tag_complete.sv pb_tag_decide.sv pb_tag_pipe.sv pb_coh.sv pb_tag_pipe_formal.sv --top pb_tag_pipe_formal
prep -top pb_tag_pipe_formal

[files]
rtl/pb_pkg.sv
rtl/common/pb_secded_pkg.sv
dv/formal/pb_secded_free.sv
rtl/common/pb_rr_arb.sv
rtl/bank/pb_bank_pkg.sv
dv/formal/pb_tag_ram_free.sv
rtl/bank/pb_tag_victim.sv
rtl/bank/pb_tag_core_op.sv
rtl/bank/pb_tag_complete.sv
rtl/bank/pb_tag_decide.sv
rtl/bank/pb_tag_pipe.sv
rtl/bank/pb_coh.sv
dv/formal/pb_tag_pipe_formal.sv
