// Victim under tracker checker

module pb_tag_pipe_victim_sva
  import pb_pkg::*;
  import pb_bank_pkg::*;
#(
    localparam int TRACKERS = TRACKERS_PER_BANK
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_alloc_valid,
    input pb_bk_mshr_alloc_t                i_alloc,
    input logic              [TRACKERS-1:0] i_active,
    input pb_set_t                          i_set        [TRACKERS],
    input pb_way_t                          i_way        [TRACKERS]
);

  logic [TRACKERS-1:0] under;

  // Find the trackers active on the way that a miss takes
  always_comb begin
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      under[tracker] = i_active[tracker] && (i_set[tracker] == i_alloc.set) &&
          (i_way[tracker] == i_alloc.way);
    end
  end

  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  a_victim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
      i_alloc_valid && i_alloc.fill && i_alloc.answer |-> under == '0)
  else
    $error(
        "pb_tag_pipe_victim_sva: miss takes set %0d way %0d under tracker %b",
        i_alloc.set,
        i_alloc.way,
        under
    );

endmodule

bind pb_bank pb_tag_pipe_victim_sva u_victim_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_alloc_valid(mshr_alloc_valid),
    .i_alloc      (mshr_alloc),
    .i_active     (u_coh.active_r),
    .i_set        (u_coh.set_r),
    .i_way        (u_coh.way_r)
);
