// L1-D owner and grant checker

module pb_coh_owner_sva
  import pb_pkg::*;
  import pb_bank_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input pb_bk_op_t        i_op,
    input pb_tag_row_t      i_row,
    input pb_way_mask_t     i_hit,
    input pb_bk_trk_info_t  i_info,
    input pb_tag_row_t      o_row,
    input logic             o_fb_valid,
    input pb_bk_fb_t        o_fb,
    input logic             o_lane_push_valid,
    input pb_bk_lane_push_t o_lane_push
);

  logic          decided;
  logic          granted;
  pb_core_vec_t  self;
  pb_way_t       way;
  pb_tag_entry_t read_entry;
  pb_tag_entry_t written_entry;
  logic          others_before;
  logic          rows_owned;

  // Find the answered way and its entry before and after the decision
  always_comb begin
    way = '0;
    for (int index = 0; index < NUM_WAYS; index++) begin
      if (i_hit[index]) begin
        way = pb_way_t'(index);
      end
    end
    if (i_op.op == BOP_FILL) begin
      way = i_op.way;
    end else if (i_op.op == BOP_COH_DONE) begin
      way = i_info.way;
    end
    read_entry = i_row[way];
    written_entry = o_row[way];
  end

  assign decided = i_valid && o_fb_valid && !o_fb.retry;
  assign granted = decided && o_lane_push_valid && (o_lane_push.beats != '0) &&
      (o_lane_push.grant != GRANT_NONE);
  assign self = pb_core_vec_t'(1) << i_op.core;

  // Find other copies in the entry read, which only a completed write tracker removes
  assign others_before = (read_entry.state != TS_I) && (((read_entry.sharers & ~self) != '0) ||
      (read_entry.l1i != '0) || (read_entry.svb != '0)) &&
      !(i_op.op == BOP_COH_DONE && i_info.kind == TK_REQUEST);

  always_comb begin
    rows_owned = 1'b1;
    for (int index = 0; index < NUM_WAYS; index++) begin
      if (o_row[index].state != TS_I && o_row[index].owner && !$onehot(o_row[index].sharers)) begin
        rows_owned = 1'b0;
      end
    end
  end

  // Skip reset and its first cycle, since T2 holds power-up values until the first reset edge
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) decided |-> rows_owned)
  else
    $error("pb_coh_owner_sva: %s writes an owner flag without exactly one sharer", i_op.op.name());

  a_unique_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      granted && o_lane_push.grant == GRANT_UNIQUE |-> !others_before)
  else
    $error(
        "pb_coh_owner_sva: %s grants E to core %0d beside other copies", i_op.op.name(), i_op.core
    );

  a_presence_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      granted && o_lane_push.grant == GRANT_UNIQUE |->
      written_entry.state inside {TS_E, TS_M} && written_entry.owner &&
      written_entry.sharers == self && written_entry.l1i == '0 && written_entry.svb == '0)
  else
    $error(
        "pb_coh_owner_sva: E granted to core %0d, entry holds sharers %b, owner %b",
        i_op.core,
        written_entry.sharers,
        written_entry.owner
    );

  a_presence_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      granted && o_lane_push.grant == GRANT_SHARED |->
      written_entry.state != TS_I && !written_entry.owner && written_entry.sharers[i_op.core])
  else
    $error(
        "pb_coh_owner_sva: S granted to core %0d, entry holds sharers %b, owner %b",
        i_op.core,
        written_entry.sharers,
        written_entry.owner
    );

endmodule

bind pb_tag_pipe pb_coh_owner_sva u_owner_sva (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_valid          (decide),
    .i_op             (t2_op_r),
    .i_row            (t2_row_r),
    .i_hit            (t2_hit_r),
    .i_info           (i_trk_info),
    .o_row            (t2_row_new),
    .o_fb_valid       (dec_fb_valid),
    .o_fb             (dec_fb),
    .o_lane_push_valid(dec_lane_push_valid),
    .o_lane_push      (dec_lane_push)
);
