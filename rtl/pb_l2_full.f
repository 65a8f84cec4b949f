// Full build, 8 banks of 512 sets
rtl/pb_pkg.sv
-f rtl/common/common.f
rtl/top/pb_fabric_pkg.sv
rtl/top/pb_regs_map.sv
rtl/top/pb_regs_counters.sv
rtl/top/pb_regs_errlog.sv
rtl/top/pb_regs.sv
rtl/top/pb_maint.sv
rtl/top/pb_wb_buffer.sv
rtl/top/pb_fabric_if.sv
rtl/top/pb_port_pkg.sv
rtl/top/pb_port_credit.sv
rtl/top/pb_port_fetch.sv
rtl/top/pb_port_data.sv
rtl/top/pb_port_iside_queue.sv
rtl/top/pb_port_snoop.sv
rtl/top/pb_core_port.sv
-f rtl/stream/stream.f
rtl/top/pb_xbar_pick.sv
rtl/top/pb_xbar_lane.sv
rtl/top/pb_xbar.sv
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
rtl/top/pb_l2_top.sv
