// Bank request queue cover helpers

// Ports take the names of the queue's own signals, which the bind connects by name.
// The queue has no point of its own. The bank's points read promote_found.
module pb_bank_req_queue_cover
  import pb_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic                      i_promote_valid,
    input pb_line_addr_t             i_promote_addr,
    input logic          [DEPTH-1:0] live_r,
    input pb_bank_req_t              req_r          [DEPTH]
);

  logic promote_found;

  // Find a queued prefetch of the promoted line
  always_comb begin
    promote_found = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (i_promote_valid && live_r[entry] && req_r[entry].op == RQ_PREFETCH &&
          req_r[entry].addr == i_promote_addr) begin
        promote_found = 1'b1;
      end
    end
  end

endmodule

bind pb_bank_req_queue pb_bank_req_queue_cover #(.DEPTH(DEPTH)) u_cover (.*);
