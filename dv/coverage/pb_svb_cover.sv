// SVB cover points

// Ports take the names of the SVB's own signals, which the bind connects by name
module pb_svb_cover
  import pb_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic        [SVB_BLOCKS-1:0] pending_r,
    input logic        [SVB_BLOCKS-1:0] claimed_r,
    input logic        [SVB_BLOCKS-1:0] valid_r,
    input logic        [SVB_BLOCKS-1:0] killed_r,
    input logic        [SVB_BLOCKS-1:0] filled_r,
    input logic        [SVB_BLOCKS-1:0] alloc_vec,
    input logic        [SVB_BLOCKS-1:0] kill_match,
    input logic        [SVB_BLOCKS-1:0] hit_vec,
    input logic        [SVB_BLOCKS-1:0] claim_vec,
    input logic        [SVB_BLOCKS-1:0] fill_vec,
    input logic        [SVB_BLOCKS-1:0] drop_vec,
    input logic        [SVB_BLOCKS-1:0] deliver_vec,
    input logic        [SVB_BLOCKS-1:0] pf_entry_vec,
    input logic        [SVB_BLOCKS-1:0] skip_claimed,
    input logic                         pf_skip,
    input pb_svb_end_t                  end_r       [SVB_END_KINDS]
);

  typedef logic [SVB_BLOCKS-1:0] entry_mask_t;

  // Name each entry transition
  entry_mask_t alloc_invalid;
  entry_mask_t alloc_valid;
  entry_mask_t pending_fill;
  entry_mask_t pending_claim;
  entry_mask_t pending_kill;
  entry_mask_t pending_drop;
  entry_mask_t claimed_deliver;
  entry_mask_t claimed_kill;
  entry_mask_t claimed_drop;
  entry_mask_t claimed_fill;
  entry_mask_t valid_hit;
  entry_mask_t valid_kill;
  entry_mask_t killed_free;

  assign alloc_invalid   = alloc_vec & ~valid_r;
  assign alloc_valid     = alloc_vec & valid_r;
  assign pending_fill    = pending_r & fill_vec & ~kill_match & ~claim_vec;
  assign pending_claim   = pending_r & claim_vec & ~kill_match;
  assign pending_kill    = pending_r & kill_match & ~fill_vec & ~drop_vec;
  assign pending_drop    = pending_r & drop_vec & ~kill_match & ~claim_vec;
  assign claimed_deliver = claimed_r & deliver_vec;
  assign claimed_kill    = claimed_r & kill_match & ~filled_r & ~fill_vec & ~drop_vec;
  assign claimed_drop    = claimed_r & drop_vec & ~kill_match;
  assign claimed_fill    = claimed_r & fill_vec & ~kill_match;
  assign valid_hit       = valid_r & hit_vec;
  assign valid_kill      = valid_r & kill_match;
  assign killed_free     = killed_r & (fill_vec | drop_vec);

  // Entry transitions
  c_alloc_invalid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) alloc_invalid != '0);
  c_alloc_over_valid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) alloc_valid != '0);
  c_pending_to_valid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pending_fill != '0);
  c_pending_to_claimed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pending_claim != '0);
  c_pending_to_killed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pending_kill != '0);
  c_pending_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pending_drop != '0);
  c_claimed_filled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) claimed_fill != '0);
  c_claimed_delivered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) claimed_deliver != '0);
  c_claimed_to_killed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) claimed_kill != '0);
  c_claimed_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) claimed_drop != '0);
  c_valid_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) valid_hit != '0);
  c_valid_invalidated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) valid_kill != '0);
  c_killed_freed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) killed_free != '0);

  // Block endings
  c_end_consumed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) end_r[END_CONSUMED].valid);
  c_end_discarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) end_r[END_DISCARDED].valid);
  c_end_invalidated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) end_r[END_INVALIDATED].valid);
  c_end_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) end_r[END_DROPPED].valid);
  c_end_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) end_r[END_SKIPPED].valid);

  // Skips of a claimed entry and of a killed one
  c_skip_claimed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pf_skip && skip_claimed != '0);
  c_skip_killed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      pf_skip && (pf_entry_vec & killed_r) != '0);

endmodule

bind pb_svb pb_svb_cover u_cover (.*);
