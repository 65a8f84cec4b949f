[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS pb_pkg.sv pb_secded_pkg.sv pb_bank_pkg.sv pb_rr_arb.sv pb_bank_park.sv pb_bank_queue.sv pb_bank_req_queue.sv pb_bank_notice_queue.sv pb_bank_low_order.sv pb_bank_candidates.sv pb_bank_sources.sv pb_bank_arb.sv pb_bank_arb_formal.sv --top pb_bank_arb_formal
prep -top pb_bank_arb_formal
# Map the queue entries to flip-flops, whose live values the harness ties to the requests
# it pushes.
flatten
memory_map
opt

[files]
rtl/pb_pkg.sv
rtl/common/pb_secded_pkg.sv
rtl/bank/pb_bank_pkg.sv
rtl/common/pb_rr_arb.sv
rtl/bank/pb_bank_park.sv
rtl/bank/pb_bank_queue.sv
rtl/bank/pb_bank_req_queue.sv
rtl/bank/pb_bank_notice_queue.sv
rtl/bank/pb_bank_low_order.sv
rtl/bank/pb_bank_candidates.sv
rtl/bank/pb_bank_sources.sv
rtl/bank/pb_bank_arb.sv
dv/formal/pb_bank_arb_formal.sv
