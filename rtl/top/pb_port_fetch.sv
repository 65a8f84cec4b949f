// Core port fetch requests

module pb_port_fetch
  import pb_pkg::*;
#(
    parameter int CORE_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rst_pin_n,
    input logic i_open,
    input logic i_start,

    // Core pins
    input  logic          i_fetch_valid,
    input  pb_fetch_req_t i_fetch_req,
    output logic          o_fetch_credit,

    // SVB lookup
    input  logic          i_svb_room,
    output logic          o_lookup_valid,
    output pb_fetch_req_t o_lookup,
    input  logic          i_svb_hit,
    input  logic          i_svb_claim,
    input  logic          i_svb_retry_valid,
    input  pb_fetch_req_t i_svb_retry,
    output logic          o_svb_retry_ready,

    // Toward the crossbar
    output logic         o_xbar_valid,
    output pb_bank_req_t o_xbar_req,
    input  logic         i_xbar_ready,
    output logic         o_promote_valid,
    output pb_promote_t  o_promote,
    input  logic         i_promote_ready,

    // Fetch taken at the pins
    output logic o_accepted
);

  localparam int PROMOTE_W = $bits(pb_promote_t);
  localparam int PROMOTE_DEPTH = 2;
  localparam int BUFFER_COUNT_W = $clog2(FETCH_CREDITS + 1);
  localparam int BUFFER_PTR_W = $clog2(FETCH_CREDITS);
  localparam logic [BUFFER_PTR_W-1:0] BUFFER_LAST = BUFFER_PTR_W'(FETCH_CREDITS - 1);
  localparam int PROMOTE_COUNT_W = $clog2(PROMOTE_DEPTH + 1);

  // Bank request of a fetch
  function automatic pb_bank_req_t bank_fetch(pb_fetch_req_t req);
    pb_bank_req_t bank_req;
    bank_req              = '0;
    bank_req.core         = pb_core_t'(CORE_ID);
    bank_req.op           = RQ_FETCH;
    bank_req.id           = REQ_ID_W'(req.id);
    bank_req.addr         = req.addr;
    bank_req.demand       = !req.next_line;
    bank_req.victim_valid = req.victim_valid;
    bank_req.victim       = req.victim;
    return bank_req;
  endfunction

  // Notice-only transfer of the victim of an SVB hit
  function automatic pb_bank_req_t bank_notice(logic [FETCH_ID_W-1:0] id, pb_line_addr_t victim);
    pb_bank_req_t bank_req;
    bank_req      = '0;
    bank_req.core = pb_core_t'(CORE_ID);
    bank_req.op   = RQ_NOTICE;
    bank_req.id   = REQ_ID_W'(id);
    bank_req.addr = victim;
    return bank_req;
  endfunction

  // Input register, holding a fetch that arrived behind older ones
  logic                                in_valid_r;
  logic                                in_valid_nxt;
  pb_fetch_req_t                       in_req_r;
  logic                                accepted_r;

  // Input buffer
  logic                                buffer_push;
  logic                                buffer_pop;
  logic                                buffer_full;
  logic                                buffer_empty;
  pb_fetch_req_t                       buffer_head;
  pb_fetch_req_t                       buffer_r              [FETCH_CREDITS];
  logic          [   BUFFER_PTR_W-1:0] buffer_wr_r;
  logic          [   BUFFER_PTR_W-1:0] buffer_rd_r;
  logic          [ BUFFER_COUNT_W-1:0] buffer_count_r;
  logic          [ BUFFER_COUNT_W-1:0] buffer_count_nxt;

  // Lookup stage
  logic                                cand_valid;
  pb_fetch_req_t                       cand;
  logic                                cand_valid_r;
  logic                                cand_valid_nxt;
  pb_fetch_req_t                       cand_r;
  pb_fetch_req_t                       cand_nxt;
  logic                                cand_hold;
  logic                                out_free;
  logic                                lookup_go;
  logic                                retry_go;
  logic                                miss;
  logic                                claim;
  logic                                notice;

  // Output register toward the crossbar
  logic                                out_valid_r;
  logic                                out_valid_nxt;
  logic                                out_load;
  pb_bank_req_t                        out_req_r;

  // Promotions
  logic                                promote_full;
  logic                                promote_empty;
  logic          [      PROMOTE_W-1:0] promote_head;
  logic          [PROMOTE_COUNT_W-1:0] promote_count;
  pb_promote_t                         promote_new;
  logic                                promote_tail_valid_r;
  pb_line_addr_t                       promote_tail_victim_r;
  logic                                promote_prev_valid_r;
  pb_line_addr_t                       promote_prev_victim_r;
  logic                                lookup_guard;
  logic                                retry_guard;

  // Capture the pins, straight into the candidate when nothing older waits
  assign in_valid_nxt = i_open && i_fetch_valid && (cand_hold || !buffer_empty || in_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      accepted_r <= 1'b0;
    end else begin
      in_valid_r <= in_valid_nxt;
      accepted_r <= i_open && i_fetch_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fetch_valid) begin
      in_req_r <= i_fetch_req;
    end
  end

  // Hold what the lookup stage cannot take yet. The input register's fetch is
  // written into the next free slot whenever it is valid, and the push only
  // moves the pointer, because the push waits for the late lookup. The slot is
  // free, since the credits bound the candidate, the buffer and the input
  // register together.
  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      buffer_r[buffer_wr_r] <= in_req_r;
    end
  end

  always_comb begin
    buffer_count_nxt = buffer_count_r;
    if (buffer_push && !buffer_pop) begin
      buffer_count_nxt = buffer_count_r + 1'b1;
    end else if (buffer_pop && !buffer_push) begin
      buffer_count_nxt = buffer_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_wr_r    <= '0;
      buffer_rd_r    <= '0;
      buffer_count_r <= '0;
    end else begin
      if (buffer_push) begin
        buffer_wr_r <= (buffer_wr_r == BUFFER_LAST) ? '0 : buffer_wr_r + 1'b1;
      end
      if (buffer_pop) begin
        buffer_rd_r <= (buffer_rd_r == BUFFER_LAST) ? '0 : buffer_rd_r + 1'b1;
      end
      buffer_count_r <= buffer_count_nxt;
    end
  end

  assign buffer_head = buffer_r[buffer_rd_r];
  assign buffer_empty = (buffer_count_r == '0);
  assign buffer_full = (buffer_count_r == BUFFER_COUNT_W'(FETCH_CREDITS));

  // Keep the oldest fetch in a register of its own. The lookup address fans
  // out to every SVB entry and stream, so it must not wait for the buffer's
  // read select. The next candidate is the oldest of the buffer, the input
  // register and the pins, and the late lookup enables the load only.
  assign cand_hold = cand_valid_r && !lookup_go;

  always_comb begin
    if (!buffer_empty) begin
      cand_nxt = buffer_head;
    end else if (in_valid_r) begin
      cand_nxt = in_req_r;
    end else begin
      cand_nxt = i_fetch_req;
    end
  end

  assign cand_valid_nxt = cand_hold || !buffer_empty || in_valid_r || (i_open && i_fetch_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= cand_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!cand_hold) begin
      cand_r <= cand_nxt;
    end
  end

  assign cand_valid = cand_valid_r;
  assign cand = cand_r;

  // Hold a fetch or a retry of a line that a waiting promotion names as its
  // victim until the promotion has left. The crossbar delivers a promotion a
  // cycle after taking it, in no order with the fetch channel, so the fetch
  // could reach the bank first, and the victim's notice would then clear the
  // L1-I bit of a line the core holds again. With two entries, the buffer
  // holds the last promotion pushed, and the one pushed before it when full.
  // The guard keeps both victims in registers of its own, so that it does not
  // wait for the buffer's read select.
  if (PROMOTE_DEPTH != 2) begin : g_promote_depth_check
    $error(
        "pb_port_fetch: the victim guard covers two promotions, the buffer holds %0d", PROMOTE_DEPTH
    );
  end

  assign lookup_guard = !promote_empty && ((promote_full && promote_prev_valid_r &&
                                             promote_prev_victim_r == cand.addr) ||
                                            (promote_tail_valid_r &&
                                             promote_tail_victim_r == cand.addr));
  assign retry_guard = !promote_empty && ((promote_full && promote_prev_valid_r &&
                                           promote_prev_victim_r == i_svb_retry.addr) ||
                                          (promote_tail_valid_r &&
                                           promote_tail_victim_r == i_svb_retry.addr));

  // Look it up when its answer has a place whatever the SVB says
  assign out_free = !out_valid_r || i_xbar_ready;
  assign retry_go = i_svb_retry_valid && out_free && !retry_guard;
  assign lookup_go = cand_valid && out_free && !i_svb_retry_valid && i_svb_room && !promote_full &&
      !lookup_guard;
  assign miss = lookup_go && !i_svb_hit && !i_svb_claim;
  assign claim = lookup_go && i_svb_claim;
  assign notice = lookup_go && i_svb_hit && cand.victim_valid;

  assign buffer_pop = !cand_hold && !buffer_empty;
  assign buffer_push = in_valid_r && (cand_hold || !buffer_empty);

  assign o_lookup_valid = lookup_go;
  assign o_lookup = cand;
  assign o_svb_retry_ready = out_free && !retry_guard;

  // Load the output register with a retry, a miss or the notice of a hit.
  // The payload is written whenever the register is free and has a candidate,
  // so neither the lookup's room nor the late SVB verdict drives the enable of
  // its wide data. The verdict picks the form, and the valid says what was loaded.
  assign out_load = out_free && (i_svb_retry_valid || cand_valid);
  assign out_valid_nxt = (out_valid_r && !i_xbar_ready) || retry_go || miss || notice;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      if (i_svb_retry_valid) begin
        out_req_r <= bank_fetch(i_svb_retry);
      end else if (i_svb_hit) begin
        out_req_r <= bank_notice(cand.id, cand.victim);
      end else begin
        out_req_r <= bank_fetch(cand);
      end
    end
  end

  assign o_xbar_valid = out_valid_r;
  assign o_xbar_req   = out_req_r;

  // Promote the prefetch of a claimed entry
  always_comb begin
    promote_new              = '0;
    promote_new.core         = pb_core_t'(CORE_ID);
    promote_new.addr         = cand.addr;
    promote_new.victim_valid = cand.victim_valid;
    promote_new.victim       = cand.victim;
  end

  pb_fifo #(
      .WIDTH(PROMOTE_W),
      .DEPTH(PROMOTE_DEPTH)
  ) u_promote (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (claim),
      .i_wdata(promote_new),
      .o_full (promote_full),
      .i_pop  (o_promote_valid && i_promote_ready),
      .o_rdata(promote_head),
      .o_empty(promote_empty),
      .o_count(promote_count)
  );

  // Keep the victims of the last two promotions pushed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      promote_tail_valid_r <= 1'b0;
      promote_prev_valid_r <= 1'b0;
    end else if (claim) begin
      promote_tail_valid_r <= cand.victim_valid;
      promote_prev_valid_r <= promote_tail_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (claim) begin
      promote_tail_victim_r <= cand.victim;
      promote_prev_victim_r <= promote_tail_victim_r;
    end
  end

  assign o_promote_valid = !promote_empty;
  assign o_promote = pb_promote_t'(promote_head);

  // Return a credit as a fetch leaves the buffer
  pb_port_credit #(
      .CREDITS(FETCH_CREDITS)
  ) u_credit (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .i_return(lookup_go),
      .o_credit(o_fetch_credit)
  );

  assign o_accepted = accepted_r;

  logic unused_counts;
  assign unused_counts = ^promote_count;

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Credits keep the buffer from overflowing
  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) in_valid_r |-> !buffer_full)
  else $error("pb_port_fetch: fetch %0d arrived with the buffer full", in_req_r.id);

  a_buffer_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) buffer_pop |-> !buffer_empty)
  else $error("pb_port_fetch: buffer popped while empty");

  // A fetch waits in the input register only behind the candidate
  a_input_behind_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (in_valid_r || !buffer_empty) |-> cand_valid_r)
  else $error("pb_port_fetch: fetch %0d waits with no candidate ahead", in_req_r.id);

  // The SVB answers only a lookup, and with one verdict
  a_svb_answer_with_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (i_svb_hit || i_svb_claim) |-> o_lookup_valid && !(i_svb_hit && i_svb_claim))
  else
    $error(
        "pb_port_fetch: SVB hit %0b claim %0b for lookup %0b",
        i_svb_hit,
        i_svb_claim,
        o_lookup_valid
    );

  // Crossbar and promotion handshakes hold their payload
  a_xbar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_xbar_valid && !i_xbar_ready |=> o_xbar_valid && $stable(
      o_xbar_req
  ))
  else $error("pb_port_fetch: crossbar request dropped or changed before it was taken");

  a_retry_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    i_svb_retry_valid && !o_svb_retry_ready |=> i_svb_retry_valid && $stable(
      i_svb_retry
  ))
  else $error("pb_port_fetch: SVB retry dropped or changed before it was taken");

  // The L1-I set index holds the bank bits, so a victim shares its fetch's bank.
  // The pins are not checked while the reset pin is low.
  logic victim_bank_match;

  assign victim_bank_match = !i_fetch_req.victim_valid || (pb_addr_bank(
      i_fetch_req.victim
  ) == pb_addr_bank(
      i_fetch_req.addr
  ));

  a_victim_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_rst_pin_n || !check_en_r)
    i_open && i_fetch_valid |-> victim_bank_match)
  else
    $error(
        "pb_port_fetch: fetch %0d of %h names victim %h of bank %0d",
        i_fetch_req.id,
        i_fetch_req.addr,
        i_fetch_req.victim,
        pb_addr_bank(
            i_fetch_req.victim
        )
    );

  // Count the fetch-channel transfers the port owes the crossbar. Each lookup
  // and retry loads at most one, and none is lost or overwritten.
  int transfers_owed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      transfers_owed <= 0;
    end else begin
      transfers_owed <= transfers_owed + int'(retry_go) + int'(miss) + int'(notice) -
          int'(o_xbar_valid && i_xbar_ready);
    end
  end

  a_transfer_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    transfers_owed == int'(out_valid_r))
  else
    $error(
        "pb_port_fetch: %0d transfers owed with the output register at %0b",
        transfers_owed,
        out_valid_r
    );

  a_out_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    out_valid_r && !i_xbar_ready |-> !retry_go && !lookup_go)
  else $error("pb_port_fetch: waiting crossbar transfer overwritten");

  // A hit with a victim sends exactly its notice in the next cycle
  pb_line_addr_t notice_victim_r;

  always_ff @(posedge i_clk) notice_victim_r <= cand.victim;

  a_notice_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    notice |=> o_xbar_valid && o_xbar_req.op == RQ_NOTICE && o_xbar_req.addr == notice_victim_r &&
      o_xbar_req.core == pb_core_t'(CORE_ID))
  else $error("pb_port_fetch: SVB hit with victim %h sent no notice", notice_victim_r);

  // The fetch channel carries fetches and notices, and a notice names no victim of its own
  a_xbar_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_xbar_valid |-> o_xbar_req.op == RQ_FETCH || (o_xbar_req.op == RQ_NOTICE &&
      !o_xbar_req.victim_valid && !o_xbar_req.demand))
  else $error("pb_port_fetch: crossbar transfer of op %0d", o_xbar_req.op);

  // The guard's copy of the head's victim equals the buffer's
  a_guard_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_promote_valid |-> (promote_full ? {promote_prev_valid_r, promote_prev_victim_r} :
      {promote_tail_valid_r, promote_tail_victim_r}) == {o_promote.victim_valid, o_promote.victim})
  else
    $error(
        "pb_port_fetch: guard holds victim %h for the promotion of %h",
        promote_full ? promote_prev_victim_r : promote_tail_victim_r,
        o_promote.addr
    );

  // Promotions are never pushed into a full buffer, and wait unchanged
  a_promote_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) claim |-> !promote_full)
  else $error("pb_port_fetch: claim of %h with the promotion buffer full", cand.addr);

  a_promote_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_promote_valid && !i_promote_ready |=> o_promote_valid && $stable(
      o_promote
  ))
  else $error("pb_port_fetch: promotion dropped or changed before it was taken");

  a_promote_victim_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_promote_valid && o_promote.victim_valid |->
      pb_addr_bank(
      o_promote.victim
  ) == pb_addr_bank(
      o_promote.addr
  ))
  else
    $error(
        "pb_port_fetch: promotion of %h names victim %h of another bank",
        o_promote.addr,
        o_promote.victim
    );
`endif

endmodule
