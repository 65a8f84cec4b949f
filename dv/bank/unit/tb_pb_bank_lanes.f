// Bank lanes smoke test
rtl/pb_pkg.sv
rtl/common/pb_secded_pkg.sv
rtl/bank/pb_bank_pkg.sv
rtl/bank/pb_bank_lane.sv
rtl/bank/pb_bank_lanes.sv
dv/formal/pb_bank_lane_order_sva.sv
dv/bank/unit/tb_pb_bank_lanes.sv
