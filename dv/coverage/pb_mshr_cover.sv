// MSHR cover points

// Ports take the names of the MSHRs' own signals, which the bind connects by name
module pb_mshr_cover
  import pb_pkg::*;
  import pb_bank_pkg::*;
(
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic             [MSHRS_PER_BANK-1:0] entry_valid,
    input pb_bk_mshr_kind_e                      entry_kind     [MSHRS_PER_BANK],
    input logic                                  i_promote_valid,
    input logic             [MSHRS_PER_BANK-1:0] promote_sel,
    input logic                                  data_stray,
    input logic                                  comp_stray,
    input logic                                  stray_hold_r,
    input logic             [MSHRS_PER_BANK-1:0] wb_tracked_r
);

  int prefetch_live;
  int maint_live;

  // Count the live entries of each kind
  always_comb begin
    prefetch_live = 0;
    maint_live = 0;
    for (int entry = 0; entry < MSHRS_PER_BANK; entry++) begin
      if (entry_valid[entry] && entry_kind[entry] == MK_PREFETCH) begin
        prefetch_live++;
      end
      if (entry_valid[entry] && entry_kind[entry] == MK_MAINT) begin
        maint_live++;
      end
    end
  end

  // Occupancy
  c_all_live :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &entry_valid);
  c_prefetch_limit_live :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) prefetch_live == MSHR_PREFETCH_MAX);
  c_maint_limit_live :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) maint_live == MSHR_MAINT_MAX);

  // A promotion that finds its prefetch in an MSHR
  c_promote_in_mshr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_promote_valid && promote_sel != '0);

  // Stray fabric answers
  c_stray_read_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) data_stray);
  c_stray_completion :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) comp_stray);
  c_stray_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stray_hold_r);

  // A write-back that a flushing command waits for
  c_write_back_collected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wb_tracked_r != '0);

endmodule

bind pb_mshr pb_mshr_cover u_cover (.*);
