// Bank cover points

// Ports take the names of the bank's own signals, which the bind connects by name
module pb_bank_cover
  import pb_pkg::*;
  import pb_bank_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   o_err_valid,
    input pb_err_report_t                         o_err,
    input pb_bank_events_t                        o_events,
    input logic                                   o_ext_snoop_ready,
    input logic                                   i_ext_snoop_valid,
    input logic                                   i_promote_valid,
    input pb_promote_t                            i_promote,
    input logic                                   t2_decide,
    input pb_bk_op_t                              t2_op,
    input pb_bk_mshr_look_t                       t2_mshr_look,
    input logic             [ MSHRS_PER_BANK-1:0] mshr_outstanding,
    input logic             [ MSHRS_PER_BANK-1:0] mshr_can_merge,
    input pb_bk_mshr_kind_e                       mshr_kind       [MSHRS_PER_BANK],
    input logic             [ MSHRS_PER_BANK-1:0] mshr_promoted,
    input logic             [      NUM_CORES-1:0] queue_promoted
);

  if (NUM_CORES != 4) begin : g_cores
    $error("pb_bank_cover: written for the low queues of 4 cores, the build has %0d", NUM_CORES);
  end

  logic [MSHRS_PER_BANK-1:0] waiters_full;
  logic                      fifth_request;

  // Mark the MSHRs that take no further waiter before their fill. A demand or
  // prefetch MSHR that still waits for its fill refuses a merge only when its
  // four waiter slots are taken.
  always_comb begin
    for (int entry = 0; entry < MSHRS_PER_BANK; entry++) begin
      waiters_full[entry] = mshr_outstanding[entry] && !mshr_can_merge[entry] &&
          (mshr_kind[entry] inside {MK_DEMAND, MK_PREFETCH});
    end
  end

  assign fifth_request = t2_decide && pb_bk_is_read(t2_op.op) && pb_bk_is_core_op(t2_op.op) &&
      t2_mshr_look.on_read && !t2_mshr_look.on_wb && !t2_mshr_look.can_merge &&
      waiters_full[t2_mshr_look.idx];

  // Errors the bank reports
  c_err_tag_single :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kinds[ERR_TAG_SINGLE]);
  c_err_tag_double :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kinds[ERR_TAG_DOUBLE]);
  c_err_tag_hard :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kinds[ERR_TAG_HARD]);
  c_err_data_single :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kinds[ERR_DATA_SINGLE]);
  c_err_data_double :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kinds[ERR_DATA_DOUBLE]);
  c_err_poison_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kinds[ERR_POISON_FILL]);
  c_err_log_double :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kinds[ERR_LOG_DOUBLE]);
  c_err_fabric_id :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.kinds[ERR_FABRIC_ID]);
  c_err_several :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && o_err.count > 1);

  // Events
  c_prefetch_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_events.prefetch_drop);
  c_prefetch_aged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_events.prefetch_aged);
  c_back_invalidate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_events.back_invalidate);

  // An external snoop held back by a full snoop queue
  c_ext_snoop_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ext_snoop_valid && !o_ext_snoop_ready);

  // A read of a core that finds the MSHR of its line holding four waiters
  c_fifth_request_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fifth_request);

  // A promotion that finds its prefetch in neither a low queue nor an MSHR
  c_promote_answered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_promote_valid && mshr_promoted == '0 && !queue_promoted[i_promote.core]);

endmodule

// Read the tag pipeline, the MSHRs and the low queues of the arbiter by their
// instance names, because the points above join state of all three
bind pb_bank pb_bank_cover u_cover (
    .*,
    .t2_decide       (u_tag_pipe.decide),
    .t2_op           (u_tag_pipe.t2_op_r),
    .t2_mshr_look    (u_tag_pipe.t2_mshr_look_r),
    .mshr_outstanding(u_mshr.entry_outstanding),
    .mshr_can_merge  (u_mshr.entry_can_merge),
    .mshr_kind       (u_mshr.entry_kind),
    .mshr_promoted   (u_mshr.promote_sel),
    .queue_promoted  ({
      u_arb.u_sources.g_queue[11].u_queue.u_cover.promote_found,
      u_arb.u_sources.g_queue[10].u_queue.u_cover.promote_found,
      u_arb.u_sources.g_queue[9].u_queue.u_cover.promote_found,
      u_arb.u_sources.g_queue[8].u_queue.u_cover.promote_found
    })
);
