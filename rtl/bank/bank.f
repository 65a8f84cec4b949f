// Bank sources
rtl/pb_pkg.sv
-f rtl/common/common.f
rtl/bank/pb_bank_pkg.sv
rtl/bank/pb_bank_park.sv
rtl/bank/pb_bank_queue.sv
rtl/bank/pb_bank_req_queue.sv
rtl/bank/pb_bank_notice_queue.sv
rtl/bank/pb_bank_low_order.sv
rtl/bank/pb_bank_candidates.sv
rtl/bank/pb_bank_sources.sv
rtl/bank/pb_bank_arb.sv
rtl/bank/pb_tag_ram.sv
rtl/bank/pb_tag_victim.sv
rtl/bank/pb_tag_core_op.sv
rtl/bank/pb_tag_complete.sv
rtl/bank/pb_tag_decide.sv
rtl/bank/pb_tag_pipe.sv
rtl/bank/pb_data_ram.sv
rtl/bank/pb_data_pipe.sv
rtl/bank/pb_mshr_entry.sv
rtl/bank/pb_mshr.sv
rtl/bank/pb_coh.sv
rtl/bank/pb_bank_lane.sv
rtl/bank/pb_bank_lanes.sv
rtl/bank/pb_bank.sv
