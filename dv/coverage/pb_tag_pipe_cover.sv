// Tag pipeline cover points

// Ports take the names of the pipeline's own signals, which the bind connects by name
module pb_tag_pipe_cover
  import pb_pkg::*;
  import pb_bank_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             decide,
    input logic             redo,
    input logic             interlock,
    input logic             t1_valid_r,
    input logic             t1_mask_empty,
    input pb_bk_op_t        t2_op_r,
    input pb_tag_row_t      t2_row_r,
    input pb_way_mask_t     t2_hit_r,
    input pb_way_mask_t     t2_double_r,
    input logic             t2_hard_r,
    input logic             t2_victim_valid_r,
    input pb_way_t          t2_victim_way_r,
    input pb_bk_mshr_look_t t2_mshr_look_r
);

  logic read_miss;
  pb_tag_entry_t victim;
  pb_tag_state_e hit_state;
  logic fallback_r;

  assign read_miss = decide && pb_bk_is_read(t2_op_r.op) && (t2_hit_r == '0);
  assign victim = t2_row_r[t2_victim_way_r];

  // Follow the empty-mask fallback of the T1 op into T2, as the pipeline moves it
  always_ff @(posedge i_clk) begin
    if (!redo && t1_valid_r && !interlock) fallback_r <= t1_mask_empty;
  end

  // Take the state of the hit way, or invalid on a miss
  always_comb begin
    hit_state = TS_I;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (t2_hit_r[way]) begin
        hit_state = t2_row_r[way].state;
      end
    end
  end

  // Victim choice on a read miss
  c_no_eligible_victim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) read_miss && !t2_victim_valid_r);
  c_empty_mask_fallback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) read_miss && fallback_r);
  c_victim_l1d_owned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      read_miss && t2_victim_valid_r && victim.state != TS_I && victim.owner);

  // A prefetch dropped at the MSHR limit
  c_prefetch_drop_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      read_miss && t2_op_r.op == BOP_PREFETCH && !t2_mshr_look_r.hit && !t2_mshr_look_r.prefetch_ok);

  // Tag errors
  c_tag_correct_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) redo && t2_double_r == '0);
  c_tag_double :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decide && t2_double_r != '0);
  c_tag_hard :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decide && t2_hard_r);

  // External snoops in each line state, and against a WriteBack not yet sent
  c_snoop_shared_i :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_SNOOP_SHARED && hit_state == TS_I);
  c_snoop_shared_s :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_SNOOP_SHARED && hit_state == TS_S);
  c_snoop_shared_e :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_SNOOP_SHARED && hit_state == TS_E);
  c_snoop_shared_m :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_SNOOP_SHARED && hit_state == TS_M);
  c_snoop_unique_i :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_SNOOP_UNIQUE && hit_state == TS_I);
  c_snoop_unique_s :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_SNOOP_UNIQUE && hit_state == TS_S);
  c_snoop_unique_e :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_SNOOP_UNIQUE && hit_state == TS_E);
  c_snoop_unique_m :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_SNOOP_UNIQUE && hit_state == TS_M);
  c_snoop_on_writeback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op inside {BOP_SNOOP_SHARED, BOP_SNOOP_UNIQUE} && t2_mshr_look_r.on_wb);

  // An external snoop while a Cbo of the line waits for its maintenance request
  c_snoop_on_cbo :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op inside {BOP_SNOOP_SHARED, BOP_SNOOP_UNIQUE} && t2_mshr_look_r.hit &&
      t2_mshr_look_r.kind == MK_CMO);

  // Cbo operations in each line state
  c_cbo_clean_i :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_CBO_CLEAN && hit_state == TS_I);
  c_cbo_clean_s :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_CBO_CLEAN && hit_state == TS_S);
  c_cbo_clean_e :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_CBO_CLEAN && hit_state == TS_E);
  c_cbo_clean_m :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_CBO_CLEAN && hit_state == TS_M);
  c_cbo_flush_i :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_CBO_FLUSH && hit_state == TS_I);
  c_cbo_flush_s :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_CBO_FLUSH && hit_state == TS_S);
  c_cbo_flush_e :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_CBO_FLUSH && hit_state == TS_E);
  c_cbo_flush_m :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_CBO_FLUSH && hit_state == TS_M);
  c_cbo_inval_i :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_CBO_INVAL && hit_state == TS_I);
  c_cbo_inval_s :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_CBO_INVAL && hit_state == TS_S);
  c_cbo_inval_e :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_CBO_INVAL && hit_state == TS_E);
  c_cbo_inval_m :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && t2_op_r.op == BOP_CBO_INVAL && hit_state == TS_M);

endmodule

bind pb_tag_pipe pb_tag_pipe_cover u_cover (.*);
