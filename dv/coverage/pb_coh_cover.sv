// Coherence engine cover points

// Ports take the names of the engine's own signals, which the bind connects by name
module pb_coh_cover
  import pb_pkg::*;
  import pb_bank_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic            [TRACKERS_PER_BANK-1:0] active_r,
    input pb_bk_trk_kind_e                         kind_r      [TRACKERS_PER_BANK],
    input pb_line_addr_t                           addr_r      [TRACKERS_PER_BANK],
    input pb_core_vec_t                            inval_seen_r[TRACKERS_PER_BANK],
    input pb_core_vec_t                            l1d_seen_r  [TRACKERS_PER_BANK],
    input pb_core_vec_t                            stray
);

  logic reserved_waits;
  logic both_answers;

  // Find an external snoop tracker beside a core tracker of its line, and a
  // core that answered both snoops of one operation
  always_comb begin
    reserved_waits = 1'b0;
    both_answers   = 1'b0;
    for (int first = 0; first < TRACKERS_PER_BANK; first++) begin
      if (active_r[first] && (inval_seen_r[first] & l1d_seen_r[first]) != '0) begin
        both_answers = 1'b1;
      end
      for (int second = 0; second < TRACKERS_PER_BANK; second++) begin
        if (active_r[first] && active_r[second] && kind_r[first] == TK_EXT &&
            kind_r[second] != TK_EXT && addr_r[first] == addr_r[second]) begin
          reserved_waits = 1'b1;
        end
      end
    end
  end

  c_all_trackers_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &active_r);
  c_reserved_waits_on_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reserved_waits);
  c_invalidate_i_and_l1d_answer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) both_answers);
  c_stray_core_answer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stray != '0);

endmodule

bind pb_coh pb_coh_cover u_cover (.*);
