// Bank arbiter smoke test
rtl/pb_pkg.sv
rtl/common/pb_fifo.sv
rtl/common/pb_rr_arb.sv
rtl/common/pb_secded_pkg.sv
rtl/bank/pb_bank_pkg.sv
rtl/bank/pb_bank_park.sv
rtl/bank/pb_bank_queue.sv
rtl/bank/pb_bank_req_queue.sv
rtl/bank/pb_bank_notice_queue.sv
rtl/bank/pb_bank_low_order.sv
rtl/bank/pb_bank_candidates.sv
rtl/bank/pb_bank_sources.sv
rtl/bank/pb_bank_arb.sv
dv/formal/pb_bank_arb_aging_sva.sv
dv/bank/unit/tb_pb_bank_arb.sv
