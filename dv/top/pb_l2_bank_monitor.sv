// Bank load monitor

module pb_l2_bank_monitor
  import pb_pkg::*;
  import pb_bank_pkg::*;
  import pb_top_tb_pkg::*;
#(
    parameter int BANK = 0,
    parameter int QUEUES = 3 * NUM_CORES,
    parameter int SOURCES = ARB_SOURCES
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_fetch_valid    [NUM_CORES],
    input logic                           i_fetch_ready    [NUM_CORES],
    input pb_bank_req_t                   i_fetch_req      [NUM_CORES],
    input logic                           i_low_valid      [NUM_CORES],
    input logic                           i_low_ready      [NUM_CORES],
    input pb_bank_req_t                   i_low_req        [NUM_CORES],
    input logic                           i_head_valid     [   QUEUES],
    input logic             [SOURCES-1:0] i_ready,
    input logic                           i_stall,
    input logic                           i_slot_busy,
    input logic                           i_pick,
    input pb_bk_op_t                      i_pick_op,
    input logic                           i_issue_valid,
    input pb_bk_op_t                      i_issue,
    input logic                           i_fb_valid,
    input pb_bk_fb_t                      i_fb,
    input logic                           i_lane_push_valid,
    input pb_bk_lane_push_t               i_lane_push,
    input logic                           i_lane_valid     [NUM_CORES][NUM_LANES],
    input pb_lane_beat_t                  i_lane_beat      [NUM_CORES][NUM_LANES],
    input logic                           i_lane_ready     [NUM_CORES][NUM_LANES]
);

  longint cycle;
  pb_top_bank_stats::wait_e slot_owner_r;

  // Sort an issued operation into the load kinds
  function automatic pb_top_bank_stats::load_e load_kind(pb_bk_op_t op);
    case (op.src.kind)
      SRC_FETCH: return pb_top_bank_stats::LOAD_FETCH;
      SRC_DATA: return pb_top_bank_stats::LOAD_DATA;
      SRC_MSHR:
      return (op.op == BOP_CMO_DONE) ? pb_top_bank_stats::LOAD_COMPLETION :
          pb_top_bank_stats::LOAD_FILL;
      SRC_COH: return pb_top_bank_stats::LOAD_COMPLETION;
      SRC_SNOOP: return pb_top_bank_stats::LOAD_SNOOP;
      SRC_LOW:
      return (op.op == BOP_PREFETCH) ? pb_top_bank_stats::LOAD_PREFETCH :
          pb_top_bank_stats::LOAD_LOG;
      SRC_INDEX: return pb_top_bank_stats::LOAD_INDEX;
      SRC_WALK: return pb_top_bank_stats::LOAD_WALK;
      default: return pb_top_bank_stats::LOAD_OTHER;
    endcase
  endfunction

  // Name what a ready fetch head lost to
  function automatic pb_top_bank_stats::wait_e lost_to(pb_bk_op_t op);
    case (op.src.kind)
      SRC_MSHR, SRC_COH, SRC_SNOOP:
      return (op.resv_beats == '0) ? pb_top_bank_stats::WAIT_URGENT_SILENT :
          pb_top_bank_stats::WAIT_URGENT_ANSWER;
      SRC_DATA: return pb_top_bank_stats::WAIT_DATA;
      SRC_FETCH: return pb_top_bank_stats::WAIT_FETCH;
      SRC_WALK: return pb_top_bank_stats::WAIT_WALK;
      default: return pb_top_bank_stats::WAIT_LOW;
    endcase
  endfunction

  // Name the holder of the data slot after an issue
  function automatic pb_top_bank_stats::wait_e slot_owner(pb_bk_op_t op);
    case (op.src.kind)
      SRC_LOW:   return pb_top_bank_stats::WAIT_SLOT_LOW;
      SRC_DATA:  return pb_top_bank_stats::WAIT_SLOT_DATA;
      SRC_FETCH: return pb_top_bank_stats::WAIT_SLOT_FETCH;
      default:   return pb_top_bank_stats::WAIT_SLOT_URGENT;
    endcase
  endfunction

  initial cycle = 0;

  always @(posedge i_clk) begin
    pb_top_bank_stats stats;
    stats = pb_top_tb_pkg::bank_stats();
    cycle = cycle + 1;

    if (!i_rst_n) begin
      slot_owner_r <= pb_top_bank_stats::WAIT_SLOT_URGENT;
    end else begin
      // Count the issued operation
      if (i_issue_valid) begin
        stats.note_load(BANK, load_kind(i_issue), i_issue.data_slot,
                        i_issue.src.kind inside {SRC_MSHR, SRC_COH, SRC_SNOOP, SRC_WALK} &&
                        i_issue.resv_beats == '0,
                        i_issue.hurry, cycle);
      end

      // Charge the cycle to every queued fetch. The arbiter picks in A and registers the op
      // in I, so the reasons are taken from the pick, and the data slot from the op in I.
      for (int core = 0; core < NUM_CORES; core++) begin
        pb_top_bank_stats::wait_e reason;
        logic picked_now;
        picked_now = i_pick && i_pick_op.src.kind == SRC_FETCH &&
            i_pick_op.src.core == pb_core_t'(core);
        reason = pb_top_bank_stats::WAIT_LINE;
        if (!i_head_valid[core]) begin
          reason = pb_top_bank_stats::WAIT_LINE;
        end else if (i_stall && i_issue_valid) begin
          reason = pb_top_bank_stats::WAIT_STALL;
        end else if (!i_ready[core]) begin
          if (!i_slot_busy) begin
            reason = pb_top_bank_stats::WAIT_LANE;
          end else begin
            reason = slot_owner_r;
          end
        end else if (i_pick && !picked_now) begin
          reason = lost_to(i_pick_op);
        end
        if (picked_now) stats.note_issue(BANK, core, int'(i_pick_op.id), cycle);
        stats.note_wait(BANK, core, reason, i_head_valid[core]);
      end

      // Take the decision or retry of a fetch
      if (i_fb_valid && i_fb.src.kind == SRC_FETCH) begin
        stats.note_feedback(BANK, int'(i_fb.src.core), i_fb.retry);
      end

      // Note new fetches after the charge, so their first cycle is free. A notice-only transfer
      // shares the fetch channel but is no fetch
      for (int core = 0; core < NUM_CORES; core++) begin
        if (i_fetch_valid[core] && i_fetch_ready[core]) begin
          if (i_fetch_req[core].op == RQ_NOTICE) begin
            stats.note_notice(BANK, core, i_fetch_req[core].addr, cycle);
          end else begin
            stats.note_push(BANK, core, int'(i_fetch_req[core].id), i_fetch_req[core].addr, cycle);
            if (i_fetch_req[core].victim_valid) begin
              stats.note_victim(BANK, core, i_fetch_req[core].victim, cycle);
            end
          end
        end
      end

      // Time each prefetch and log entry from its low queue to its answer on the prefetch lane
      for (int core = 0; core < NUM_CORES; core++) begin
        if (i_low_valid[core] && i_low_ready[core]) begin
          stats.note_low_push(BANK, core, i_low_req[core], cycle);
        end
        if (i_lane_valid[core][LANE_PREFETCH] && i_lane_ready[core][LANE_PREFETCH] &&
            !i_lane_beat[core][LANE_PREFETCH].beat) begin
          stats.note_low_answer(BANK, core, i_lane_beat[core][LANE_PREFETCH], cycle);
        end
      end

      // Time the fetch data into and out of its lane
      if (i_lane_push_valid && i_lane_push.lane == LANE_FETCH &&
          i_lane_push.kind == LB_FETCH_DATA) begin
        stats.note_decide(int'(i_lane_push.core), int'(i_lane_push.id), cycle);
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (i_lane_valid[core][LANE_FETCH] && i_lane_ready[core][LANE_FETCH] &&
            i_lane_beat[core][LANE_FETCH].kind == LB_FETCH_DATA &&
            !i_lane_beat[core][LANE_FETCH].beat) begin
          stats.note_lane(core, int'(i_lane_beat[core][LANE_FETCH].id), cycle);
        end
      end

      // Track the owner of the data slot in I
      if (i_pick) slot_owner_r <= slot_owner(i_pick_op);
    end
  end

endmodule
