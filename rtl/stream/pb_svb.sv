// Streamed value buffer

module pb_svb
  import pb_pkg::*;
#(
    parameter int CORE_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookup from the core port
    input  logic                           i_lookup_valid,
    input  logic          [FETCH_ID_W-1:0] i_lookup_id,
    input  pb_line_addr_t                  i_lookup_addr,
    input  logic                           i_lookup_next_line,
    output logic                           o_hit,
    output logic                           o_claim,

    // Lines toward the ordered queue
    input  logic          i_deliver_ready,
    output logic          o_deliver_valid,
    output logic          o_beat_valid,
    output pb_fetch_rsp_t o_beat,

    // Fetches resent to the bank
    output logic          o_retry_valid,
    output pb_fetch_req_t o_retry,
    input  logic          i_retry_ready,

    // InvalidateI entering the ordered queue
    input logic          i_kill_valid,
    input pb_line_addr_t i_kill_addr,

    // Prefetch lane
    input logic          i_pf_valid,
    input pb_lane_beat_t i_pf_beat,

    // Stream engine
    input  logic                             i_alloc_valid,
    input  pb_line_addr_t                    i_alloc_addr,
    input  logic          [    STREAM_W-1:0] i_alloc_stream,
    input  logic          [STREAM_GEN_W-1:0] i_alloc_gen,
    output logic                             o_alloc_ready,
    output logic          [       SVB_W-1:0] o_alloc_entry,
    input  pb_line_addr_t                    i_probe_addr,
    output logic                             o_probe_hit,
    output pb_svb_end_t                      o_end         [SVB_END_KINDS],

    // Events
    output pb_core_events_t o_events
);

  // Fetch ids a core can have outstanding
  localparam int FETCH_IDS = 1 << FETCH_ID_W;

  typedef logic [SVB_W-1:0] entry_t;
  typedef logic [SVB_BLOCKS-1:0] entry_mask_t;
  typedef logic [FETCH_IDS-1:0] id_mask_t;

  function automatic entry_mask_t entry_decode(entry_t entry);
    entry_mask_t mask;
    mask = '0;
    mask[entry] = 1'b1;
    return mask;
  endfunction

  // Encode a one-hot or empty mask
  function automatic entry_t entry_encode(entry_mask_t mask);
    entry_t entry;
    entry = '0;
    for (int unsigned i = 0; i < SVB_BLOCKS; i++) begin
      if (mask[i]) begin
        entry = entry | SVB_W'(i);
      end
    end
    return entry;
  endfunction

  // Set every bit that has a set bit of the vector below it
  function automatic entry_mask_t below_any(entry_mask_t value);
    entry_mask_t span;
    span = value << 1;
    for (int step = 1; step < SVB_BLOCKS; step = step * 2) begin
      span = span | (span << step);
    end
    return span;
  endfunction

  // Entry state, one bit per entry and state. An entry in none is invalid.
  entry_mask_t                        pending_r;
  entry_mask_t                        pending_nxt;
  entry_mask_t                        claimed_r;
  entry_mask_t                        claimed_nxt;
  entry_mask_t                        valid_r;
  entry_mask_t                        valid_nxt;
  entry_mask_t                        killed_r;
  entry_mask_t                        killed_nxt;

  // Claimed entries whose data has arrived
  entry_mask_t                        filled_r;
  entry_mask_t                        filled_nxt;

  // Next states before this cycle's delivery
  entry_mask_t                        claimed_kept;
  entry_mask_t                        filled_kept;
  entry_mask_t                        deliver_taken;

  // Entry contents
  pb_line_addr_t                      line_r            [   SVB_BLOCKS];
  logic            [    STREAM_W-1:0] stream_r          [   SVB_BLOCKS];
  logic            [STREAM_GEN_W-1:0] gen_r             [   SVB_BLOCKS];
  logic            [  FETCH_ID_W-1:0] claim_id_r        [   SVB_BLOCKS];
  entry_mask_t                        claim_next_r;

  // Line matches
  entry_mask_t                        live;
  entry_mask_t                        lookup_match;
  entry_mask_t                        kill_line_match;
  entry_mask_t                        kill_match;
  entry_mask_t                        probe_match;
  logic                               lookup_killed;

  // Allocation
  entry_mask_t                        free;
  entry_mask_t                        free_invalid;
  logic                               invalid_any_r;
  logic                               invalid_any_nxt;
  entry_mask_t                        invalid_kept;
  entry_mask_t                        eligible;
  entry_mask_t                        victim;
  entry_t                             victim_idx;
  logic                               victim_valid;
  logic                               alloc_fire;
  entry_mask_t                        alloc_vec;

  // Lookup verdicts
  entry_mask_t                        hit_line;
  entry_mask_t                        claim_line;
  logic                               lookup_go;
  entry_mask_t                        hit_vec;
  entry_mask_t                        claim_vec;
  entry_t                             hit_idx;

  // Claimed lines with their data
  entry_mask_t                        priority_mask_r;
  entry_mask_t                        priority_mask_nxt;
  entry_mask_t                        masked_ready;
  entry_mask_t                        masked_below;
  entry_mask_t                        ready_below;
  logic                               masked_any_r;
  logic                               masked_any_nxt;
  entry_mask_t                        deliver_pick;
  entry_mask_t                        deliver_after;
  entry_t                             deliver_idx;
  logic                               deliver_any;
  pb_line_addr_t                      deliver_line;
  logic                               deliver_killed;
  entry_mask_t                        deliver_open;
  logic                               deliver_fire;
  entry_mask_t                        deliver_vec;

  // Prefetch lane
  pb_prefetch_id_t                    pf_id;
  logic                               pf_data;
  logic                               pf_last;
  logic                               pf_drop;
  logic                               pf_skip;
  logic                               pf_free;
  entry_mask_t                        pf_entry_vec;
  entry_mask_t                        fill_vec;
  entry_mask_t                        drop_vec;
  entry_mask_t                        skip_claimed;
  logic                               fill_write;

  // Reservation toward the data store
  logic                               reserve_valid;
  entry_t                             reserve_entry;
  logic            [  FETCH_ID_W-1:0] reserve_id;
  logic            [    STREAM_W-1:0] reserve_stream;
  logic            [STREAM_GEN_W-1:0] reserve_gen;

  // Fetches to resend, by fetch id
  id_mask_t                           resend_r;
  id_mask_t                           resend_nxt;
  pb_line_addr_t                      resend_addr_r     [    FETCH_IDS];
  id_mask_t                           resend_next_r;
  logic                               kill_resend;
  pb_fetch_req_t                      kill_retry;
  logic                               drop_resend;
  pb_fetch_req_t                      drop_retry;
  logic                               kill_resend_r;
  pb_fetch_req_t                      kill_retry_r;
  logic                               drop_resend_r;
  pb_fetch_req_t                      drop_retry_r;
  logic                               drop_claiming;
  id_mask_t                           resend_pick;
  logic            [  FETCH_ID_W-1:0] resend_idx;
  logic                               resend_any;
  logic                               retry_load;
  id_mask_t                           resend_take;
  logic                               retry_valid_r;
  logic                               retry_valid_nxt;
  pb_fetch_req_t                      retry_r;
  pb_fetch_req_t                      retry_nxt;

  // Endings
  pb_svb_end_t                        end_nxt           [SVB_END_KINDS];
  pb_svb_end_t                        end_r             [SVB_END_KINDS];
  entry_t                             discard_idx;
  entry_t                             kill_idx;
  logic                               hit_r;
  logic                               claim_r;

  // Compare every live entry with the lookup, the kill and the probe
  assign live = valid_r | pending_r | claimed_r;

  always_comb begin
    for (int e = 0; e < SVB_BLOCKS; e++) begin
      lookup_match[e]    = live[e] && (line_r[e] == i_lookup_addr);
      kill_line_match[e] = live[e] && (line_r[e] == i_kill_addr);
      probe_match[e]     = live[e] && (line_r[e] == i_probe_addr);
    end
  end

  assign kill_match = i_kill_valid ? kill_line_match : '0;

  // Offer an invalid entry first, else the least recently allocated valid
  // one. A consumed entry is free at once, although its line is read in the
  // next two cycles. A new prefetch into it cannot return that fast, and an
  // assertion in the data store checks it. Whether any entry is invalid is
  // registered, so the choice between the two masks does not wait for a
  // reduction of the entry states.
  assign free = ~(pending_r | claimed_r | killed_r);
  assign free_invalid = free & ~valid_r;
  assign eligible = invalid_any_r ? free_invalid : free;

  pb_lru #(
      .N(SVB_BLOCKS)
  ) u_lru (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_touch       (alloc_fire),
      .i_touch_idx   (victim_idx),
      .i_eligible    (eligible),
      .o_victim      (victim),
      .o_victim_idx  (victim_idx),
      .o_victim_valid(victim_valid)
  );

  // Take the ready from the free mask, which is shallower than the pick
  assign o_alloc_ready = (free != '0);
  assign o_alloc_entry = victim_idx;
  assign alloc_fire = i_alloc_valid && o_alloc_ready;
  assign alloc_vec = alloc_fire ? victim : '0;

  // Skip a line held in any live state or allocated this cycle
  assign o_probe_hit = (probe_match != '0) || (alloc_fire && (i_alloc_addr == i_probe_addr));

  // Judge the lookup after this cycle's kill. The lookup and kill valids
  // arrive late from the core port's queue, so the matches are found without
  // them and the valids join last. An entry that matches the lookup holds the
  // lookup's line, so it is killed exactly when the kill names that line.
  assign lookup_killed = i_kill_valid && (i_kill_addr == i_lookup_addr);
  assign lookup_go = i_lookup_valid && !lookup_killed;
  assign hit_line = lookup_match & valid_r;
  assign claim_line = lookup_match & pending_r;
  assign hit_vec = lookup_go ? hit_line : '0;
  assign claim_vec = lookup_go ? claim_line : '0;
  assign hit_idx = entry_encode(hit_line);

  assign o_hit = lookup_go && (hit_line != '0);
  assign o_claim = lookup_go && (claim_line != '0);

  // Offer filled entries round robin, from the first at or above the
  // pointer, else from the lowest. A filled entry is always claimed, so
  // filled_r alone is the request, and both searches run from registers.
  assign masked_ready = filled_r & priority_mask_r;
  assign masked_below = below_any(masked_ready);
  assign ready_below = below_any(filled_r);
  assign deliver_any = (filled_r != '0);
  assign deliver_pick = masked_any_r ? (masked_ready & ~masked_below) : (filled_r & ~ready_below);
  assign deliver_idx = entry_encode(deliver_pick);

  // Move the pointer past the offered entry. The search that won already
  // holds the bits below it.
  assign deliver_after = masked_any_r ? masked_below : ready_below;
  assign priority_mask_nxt = deliver_fire ? deliver_after : priority_mask_r;

  // Register whether a filled entry lies at or above the next pointer, so the
  // search's late select comes from a flop. A delivered entry lies below its
  // own pointer, so the kept states stand for the next ones.
  assign masked_any_nxt = deliver_fire ? ((filled_kept & deliver_after) != '0) :
      ((filled_kept & priority_mask_r) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priority_mask_r <= '1;
      masked_any_r    <= 1'b0;
    end else begin
      priority_mask_r <= priority_mask_nxt;
      masked_any_r    <= masked_any_nxt;
    end
  end

  // Compare the kill with the offered line alone, which is selected from
  // registers before the kill arrives
  always_comb begin
    deliver_line = '0;
    for (int e = 0; e < SVB_BLOCKS; e++) begin
      if (deliver_pick[e]) begin
        deliver_line = deliver_line | line_r[e];
      end
    end
  end

  assign deliver_killed = i_kill_valid && (i_kill_addr == deliver_line);
  assign o_deliver_valid = deliver_any && !deliver_killed;

  // Take the delivery from the offered entry's own kill match instead, which
  // skips the line select. The offered entry is live, so the two agree.
  assign deliver_open = deliver_pick & ~kill_match;
  assign deliver_vec = i_deliver_ready ? deliver_open : '0;
  assign deliver_fire = i_deliver_ready && (deliver_open != '0);

  // Decode the prefetch lane
  assign pf_id = pb_prefetch_id_t'(i_pf_beat.id);
  assign pf_data = i_pf_valid && (i_pf_beat.kind == LB_PREFETCH_DATA);
  assign pf_last = pf_data && i_pf_beat.beat;
  assign pf_drop = i_pf_valid && (i_pf_beat.kind == LB_PREFETCH_DROP);
  assign pf_skip = i_pf_valid && (i_pf_beat.kind == LB_PREFETCH_SKIP);
  assign pf_entry_vec = entry_decode(pf_id.entry);
  assign fill_vec = pf_last ? pf_entry_vec : '0;

  // Free the entry on a drop or a skip alike. A skip differs only in its
  // ending, and one that finds its entry claimed is reported as a drop.
  assign pf_free = pf_drop || pf_skip;
  assign drop_vec = pf_free ? pf_entry_vec : '0;
  assign skip_claimed = pf_entry_vec & (claimed_r | claim_vec) & ~kill_match;

  // Store the line only for an entry still waiting for it
  assign fill_write = pf_last && ((pf_entry_vec & (pending_r | claimed_r)) != '0);

  // Reserve a hit or a claimed line in the data store, at most one a cycle
  assign reserve_valid = o_hit || deliver_fire;

  // Read both entries' fields first, so the late hit only picks between them
  always_comb begin
    if (o_hit) begin
      reserve_entry  = hit_idx;
      reserve_id     = i_lookup_id;
      reserve_stream = stream_r[hit_idx];
      reserve_gen    = gen_r[hit_idx];
    end else begin
      reserve_entry  = deliver_idx;
      reserve_id     = claim_id_r[deliver_idx];
      reserve_stream = stream_r[deliver_idx];
      reserve_gen    = gen_r[deliver_idx];
    end
  end

  pb_svb_data u_data (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_fill_hold    (pf_data && !i_pf_beat.beat),
      .i_fill_write   (fill_write),
      .i_fill_entry   (pf_id.entry),
      .i_fill_data    (i_pf_beat.data),
      .i_fill_poison  (i_pf_beat.poison),
      .i_reserve_valid(reserve_valid),
      .i_reserve_entry(reserve_entry),
      .i_reserve_id   (reserve_id),
      .o_beat_valid   (o_beat_valid),
      .o_beat         (o_beat)
  );

  // Move every entry through its states. A kill goes first, then the lookup,
  // the lane and the delivery, and the allocation of a free entry last.
  always_comb begin
    pending_nxt = pending_r;
    claimed_nxt = claimed_r;
    valid_nxt   = valid_r;
    killed_nxt  = killed_r;
    filled_nxt  = filled_r;

    for (int e = 0; e < SVB_BLOCKS; e++) begin
      // Valid: consumed by a hit or invalidated
      if (valid_r[e] && (kill_match[e] || hit_vec[e])) begin
        valid_nxt[e] = 1'b0;
      end

      // Pending: killed, claimed, filled or dropped
      if (pending_r[e]) begin
        pending_nxt[e] = 1'b0;
        if (kill_match[e]) begin
          killed_nxt[e] = !(fill_vec[e] || drop_vec[e]);
        end else if (claim_vec[e]) begin
          claimed_nxt[e] = !drop_vec[e];
          filled_nxt[e]  = fill_vec[e];
        end else if (fill_vec[e]) begin
          valid_nxt[e] = 1'b1;
        end else if (!drop_vec[e]) begin
          pending_nxt[e] = 1'b1;
        end
      end

      // Claimed: a kill or a drop resends the fetch
      if (claimed_r[e]) begin
        if (kill_match[e]) begin
          claimed_nxt[e] = 1'b0;
          killed_nxt[e]  = !(filled_r[e] || fill_vec[e] || drop_vec[e]);
        end else if (drop_vec[e]) begin
          claimed_nxt[e] = 1'b0;
        end else if (fill_vec[e]) begin
          filled_nxt[e] = 1'b1;
        end
      end

      // Killed: the late data or drop frees the entry
      if (killed_r[e] && (fill_vec[e] || drop_vec[e])) begin
        killed_nxt[e] = 1'b0;
      end
    end

    // Apply the delivery, where neither a drop nor data takes the entry
    claimed_kept = claimed_nxt;
    filled_kept = filled_nxt & claimed_kept;
    deliver_taken = deliver_vec & ~drop_vec & ~fill_vec;
    claimed_nxt = claimed_kept & ~deliver_taken;
    filled_nxt = filled_kept & ~deliver_taken;

    // Keep the invalid entries without the allocation
    invalid_kept = ~(pending_nxt | claimed_nxt | valid_nxt | killed_nxt);

    // Start a new block in the allocated entry, which was free
    pending_nxt = pending_nxt | alloc_vec;
    valid_nxt = valid_nxt & ~alloc_vec;
  end

  // Register whether an entry will be invalid. The allocation always leaves
  // its entry pending, so the late allocation valid selects between two
  // reductions of the states without it.
  assign invalid_any_nxt = alloc_fire ? ((invalid_kept & ~victim) != '0) : (invalid_kept != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r     <= '0;
      claimed_r     <= '0;
      valid_r       <= '0;
      killed_r      <= '0;
      filled_r      <= '0;
      invalid_any_r <= 1'b1;
    end else begin
      pending_r     <= pending_nxt;
      claimed_r     <= claimed_nxt;
      valid_r       <= valid_nxt;
      killed_r      <= killed_nxt;
      filled_r      <= filled_nxt;
      invalid_any_r <= invalid_any_nxt;
    end
  end

  // Write entry contents
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < SVB_BLOCKS; e++) begin
      if (alloc_vec[e]) begin
        line_r[e]   <= i_alloc_addr;
        stream_r[e] <= i_alloc_stream;
        gen_r[e]    <= i_alloc_gen;
      end
      if (claim_vec[e]) begin
        claim_id_r[e]   <= i_lookup_id;
        claim_next_r[e] <= i_lookup_next_line;
      end
    end
  end

  // Resend the fetch of a claimed entry that is killed or dropped. Fetch ids
  // are unique among the core's outstanding fetches, so each has one slot.
  assign kill_resend = i_kill_valid && ((kill_line_match & claimed_r) != '0);

  // Select the killed claim with the match vector itself, ahead of its encoding
  always_comb begin
    kill_retry      = '0;
    kill_retry.addr = i_kill_addr;
    for (int e = 0; e < SVB_BLOCKS; e++) begin
      if (kill_line_match[e]) begin
        kill_retry.id        = kill_retry.id | claim_id_r[e];
        kill_retry.next_line = kill_retry.next_line | claim_next_r[e];
      end
    end
  end

  assign drop_claiming = i_lookup_valid && ((pf_entry_vec & lookup_match & pending_r) != '0);
  assign drop_resend   = pf_free && (skip_claimed != '0);

  always_comb begin
    drop_retry           = '0;
    drop_retry.id        = drop_claiming ? i_lookup_id : claim_id_r[pf_id.entry];
    drop_retry.addr      = line_r[pf_id.entry];
    drop_retry.next_line = drop_claiming ? i_lookup_next_line : claim_next_r[pf_id.entry];
  end

  // Register both sources, which come late in the cycle, before the table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_resend_r <= 1'b0;
      drop_resend_r <= 1'b0;
    end else begin
      kill_resend_r <= kill_resend;
      drop_resend_r <= drop_resend;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_kill_valid) begin
      kill_retry_r <= kill_retry;
    end
    if (pf_free) begin
      drop_retry_r <= drop_retry;
    end
  end

  always_comb begin
    resend_nxt = resend_r & ~resend_take;
    if (kill_resend_r) begin
      resend_nxt[kill_retry_r.id] = 1'b1;
    end
    if (drop_resend_r) begin
      resend_nxt[drop_retry_r.id] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resend_r <= '0;
    end else begin
      resend_r <= resend_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < FETCH_IDS; id++) begin
      if (kill_resend_r && (int'(kill_retry_r.id) == id)) begin
        resend_addr_r[id] <= kill_retry_r.addr;
        resend_next_r[id] <= kill_retry_r.next_line;
      end else if (drop_resend_r && (int'(drop_retry_r.id) == id)) begin
        resend_addr_r[id] <= drop_retry_r.addr;
        resend_next_r[id] <= drop_retry_r.next_line;
      end
    end
  end

  // Offer them one at a time, held until the port takes each
  pb_rr_arb #(
      .N(FETCH_IDS)
  ) u_resend_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (resend_r),
      .i_advance  (retry_load),
      .o_grant    (resend_pick),
      .o_grant_idx(resend_idx),
      .o_any      (resend_any)
  );

  assign retry_load = resend_any && (!retry_valid_r || i_retry_ready);
  assign resend_take = retry_load ? resend_pick : '0;
  assign retry_valid_nxt = retry_load || (retry_valid_r && !i_retry_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_valid_r <= 1'b0;
    end else begin
      retry_valid_r <= retry_valid_nxt;
    end
  end

  // Send the resent fetch without its victim, which its promotion carried
  always_comb begin
    retry_nxt           = '0;
    retry_nxt.id        = resend_idx;
    retry_nxt.addr      = resend_addr_r[resend_idx];
    retry_nxt.next_line = resend_next_r[resend_idx];
  end

  always_ff @(posedge i_clk) begin
    if (retry_load) begin
      retry_r <= retry_nxt;
    end
  end

  assign o_retry_valid = retry_valid_r;
  assign o_retry = retry_r;

  // Report each block's ending once. A kill or a hit wins over a
  // replacement of the same entry in the same cycle, and a kill over a drop
  // or a skip. A killed entry has ended already, so its skip reports nothing.
  assign discard_idx = victim_idx;
  assign kill_idx = entry_encode(kill_line_match);

  always_comb begin
    for (int kind = 0; kind < SVB_END_KINDS; kind++) begin
      end_nxt[kind] = '0;
    end

    end_nxt[END_CONSUMED].valid = reserve_valid;
    end_nxt[END_CONSUMED].entry = reserve_entry;
    end_nxt[END_CONSUMED].stream = reserve_stream;
    end_nxt[END_CONSUMED].gen = reserve_gen;

    end_nxt[END_DISCARDED].valid = alloc_fire && ((victim & valid_r & ~kill_match & ~hit_vec) != '0);
    end_nxt[END_DISCARDED].entry = discard_idx;
    end_nxt[END_DISCARDED].stream = stream_r[discard_idx];
    end_nxt[END_DISCARDED].gen = gen_r[discard_idx];

    end_nxt[END_INVALIDATED].valid = i_kill_valid && (kill_line_match != '0);
    end_nxt[END_INVALIDATED].entry = kill_idx;
    end_nxt[END_INVALIDATED].stream = stream_r[kill_idx];
    end_nxt[END_INVALIDATED].gen = gen_r[kill_idx];

    end_nxt[END_DROPPED].valid = (pf_drop &&
        ((pf_entry_vec & (pending_r | claimed_r) & ~kill_match) != '0)) ||
        (pf_skip && (skip_claimed != '0));
    end_nxt[END_DROPPED].entry = pf_id.entry;
    end_nxt[END_DROPPED].stream = stream_r[pf_id.entry];
    end_nxt[END_DROPPED].gen = gen_r[pf_id.entry];

    end_nxt[END_SKIPPED].valid = pf_skip &&
        ((pf_entry_vec & pending_r & ~claim_vec & ~kill_match) != '0);
    end_nxt[END_SKIPPED].entry = pf_id.entry;
    end_nxt[END_SKIPPED].stream = stream_r[pf_id.entry];
    end_nxt[END_SKIPPED].gen = gen_r[pf_id.entry];
  end

  always_ff @(posedge i_clk) begin
    for (int kind = 0; kind < SVB_END_KINDS; kind++) begin
      if (!i_rst_n) begin
        end_r[kind] <= '0;
      end else begin
        end_r[kind] <= end_nxt[kind];
      end
    end
  end

  always_comb begin
    for (int kind = 0; kind < SVB_END_KINDS; kind++) begin
      o_end[kind] = end_r[kind];
    end
  end

  // Count hits, claims and endings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r   <= 1'b0;
      claim_r <= 1'b0;
    end else begin
      hit_r   <= o_hit;
      claim_r <= o_claim;
    end
  end

  always_comb begin
    o_events                   = '0;
    o_events.svb_hit           = hit_r;
    o_events.svb_claim_hit     = claim_r;
    o_events.block_consumed    = end_r[END_CONSUMED].valid;
    o_events.block_discarded   = end_r[END_DISCARDED].valid;
    o_events.block_invalidated = end_r[END_INVALIDATED].valid;
    o_events.block_dropped     = end_r[END_DROPPED].valid;
  end
  logic unused_victim_valid;
  assign unused_victim_valid = victim_valid;

  logic unused_retry;
  assign unused_retry = ^{kill_retry_r.victim_valid, kill_retry_r.victim, drop_retry_r.victim_valid,
                          drop_retry_r.victim};

  logic unused_lane;
  assign unused_lane = ^{i_pf_beat.addr, i_pf_beat.tracker, i_pf_beat.grant, i_pf_beat.idx_ptr,
                         i_pf_beat.log_bad, i_pf_beat.last, pf_id.stream, pf_id.gen};

`ifndef SYNTHESIS
  // Skip the first cycle after a reset, whose past values are those of the reset
  logic check_en_r;

  always_ff @(posedge i_clk) check_en_r <= i_rst_n;

  // Blocks that have started and not yet ended, kept by the checks alone
  entry_mask_t block_r;
  entry_mask_t ended;
  int          end_count;

  always_comb begin
    ended = '0;
    end_count = 0;
    for (int kind = 0; kind < SVB_END_KINDS; kind++) begin
      if (end_nxt[kind].valid) begin
        ended = ended | entry_decode(end_nxt[kind].entry);
        end_count++;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r <= '0;
    end else begin
      block_r <= (block_r & ~ended) | alloc_vec;
    end
  end

  // Check that no two live entries hold one line
  function automatic logic lines_unique();
    for (int i = 0; i < SVB_BLOCKS; i++) begin
      for (int j = i + 1; j < SVB_BLOCKS; j++) begin
        if (live[i] && live[j] && (line_r[i] == line_r[j])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic line_held(pb_line_addr_t addr);
    for (int i = 0; i < SVB_BLOCKS; i++) begin
      if (live[i] && (line_r[i] == addr)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Evaluate the line checks ahead of the assertions, which sample them
  logic lines_ok;
  logic alloc_line_held;

  assign lines_ok = lines_unique();
  assign alloc_line_held = line_held(i_alloc_addr);

  a_one_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    ((pending_r & (claimed_r | valid_r | killed_r)) | (claimed_r & (valid_r | killed_r)) |
      (valid_r & killed_r)) == '0)
  else $error("pb_svb %0d: an entry is in two states", CORE_ID);

  a_invalid_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    invalid_any_r == (free_invalid != '0))
  else $error("pb_svb %0d: registered invalid entry flag differs from the entry states", CORE_ID);

  a_filled_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) (filled_r & ~claimed_r) == '0)
  else $error("pb_svb %0d: data marked for an entry that is not claimed", CORE_ID);

  a_line_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) lines_ok)
  else $error("pb_svb %0d: two live entries hold one line", CORE_ID);

  a_alloc_new_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) alloc_fire |-> !alloc_line_held)
  else $error("pb_svb %0d: line %0h allocated while an entry holds it", CORE_ID, i_alloc_addr);

  // A lookup is answered only once, never from an entry killed in its cycle
  a_verdict_with_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (o_hit || o_claim) |-> i_lookup_valid && !(o_hit && o_claim))
  else
    $error("pb_svb %0d: hit %0b claim %0b for lookup %0b", CORE_ID, o_hit, o_claim, i_lookup_valid);

  a_no_hit_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (o_hit || o_claim) |-> !(i_kill_valid && i_kill_addr == i_lookup_addr) &&
      ((hit_vec | claim_vec) & killed_r) == '0)
  else
    $error("pb_svb %0d: lookup of line %0h answered from a killed entry", CORE_ID, i_lookup_addr);

  a_no_deliver_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_deliver_valid |-> !(i_kill_valid && i_kill_addr == line_r[deliver_idx]))
  else $error("pb_svb %0d: claimed line %0h offered as it is killed", CORE_ID, i_kill_addr);

  // The offer is the first filled entry at or above the pointer, else the
  // lowest, and a delivery moves the pointer just past it
  function automatic entry_mask_t lowest_set(entry_mask_t value);
    for (int i = 0; i < SVB_BLOCKS; i++) begin
      if (value[i]) begin
        return entry_mask_t'(1) << i;
      end
    end
    return '0;
  endfunction

  entry_mask_t masked_expected;
  entry_mask_t ready_expected;
  entry_mask_t offer_expected;
  entry_mask_t pointer_expected;

  assign masked_expected  = lowest_set(filled_r & priority_mask_r);
  assign ready_expected   = lowest_set(filled_r);
  assign offer_expected   = (masked_expected != '0) ? masked_expected : ready_expected;
  assign pointer_expected = ~((deliver_pick << 1) - entry_mask_t'(1));

  a_deliver_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    deliver_any == ((claimed_r & filled_r) != '0) && deliver_pick == offer_expected)
  else $error("pb_svb %0d: offered %h from filled %h", CORE_ID, deliver_pick, filled_r);

  a_masked_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    masked_any_r == ((filled_r & priority_mask_r) != '0))
  else $error("pb_svb %0d: registered pointer match differs from the filled entries", CORE_ID);

  a_deliver_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    deliver_fire |-> priority_mask_nxt == pointer_expected)
  else
    $error("pb_svb %0d: pointer %h after delivering %0d", CORE_ID, priority_mask_nxt, deliver_idx);

  // The late-combined verdicts equal those judged entry by entry
  a_verdict_per_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    hit_vec == (i_lookup_valid ? (lookup_match & valid_r & ~kill_match) : '0) &&
      claim_vec == (i_lookup_valid ? (lookup_match & pending_r & ~kill_match) : '0) &&
      o_deliver_valid == (deliver_any && ((deliver_pick & kill_match) == '0)))
  else $error("pb_svb %0d: lookup or delivery verdict differs from the entry match", CORE_ID);

  a_deliver_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    deliver_fire == (o_deliver_valid && i_deliver_ready))
  else $error("pb_svb %0d: delivery taken against the offer", CORE_ID);

  // One line reserved a cycle
  a_one_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) !(o_hit && deliver_fire))
  else $error("pb_svb %0d: a hit and a claimed line reserved together", CORE_ID);

  // Every block ends once, and exactly the live entries hold a block
  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (ended & ~block_r) == '0 && $countones(
      ended
  ) == end_count)
  else $error("pb_svb %0d: ending for entries %h holding blocks %h", CORE_ID, ended, block_r);

  a_blocks_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) block_r == live)
  else $error("pb_svb %0d: live entries %h but open blocks %h", CORE_ID, live, block_r);

  // The lane answers only prefetches in flight
  a_lane_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    (pf_data || pf_free) |-> (pf_entry_vec & (pending_r | claimed_r | killed_r)) != '0)
  else $error("pb_svb %0d: prefetch answer for idle entry %0d", CORE_ID, pf_id.entry);

  a_lane_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    pf_data && !i_pf_beat.beat |=> pf_last && pf_id == $past(
      pf_id
  ))
  else $error("pb_svb %0d: prefetch beat 1 did not follow beat 0", CORE_ID);

  // A fetch id waits for one resend at a time
  a_resend_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    !(kill_resend_r && resend_r[kill_retry_r.id]) && !(drop_resend_r && resend_r[drop_retry_r.id]) &&
      !(kill_resend_r && drop_resend_r && kill_retry_r.id == drop_retry_r.id))
  else $error("pb_svb %0d: second resend for one fetch id", CORE_ID);

  // A skip frees its entry, ends a pending block as skipped and a claimed one
  // as dropped with a resend, and leaves a killed one without an ending
  a_skip_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r) pf_skip |=> ($past(
      pf_entry_vec
  ) & (pending_r | claimed_r | killed_r)) == '0)
  else $error("pb_svb %0d: entry %0d held after its skip", CORE_ID, $past(pf_id.entry));

  a_skip_ending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    pf_skip |-> end_nxt[END_SKIPPED].valid == ((pf_entry_vec & pending_r & ~claim_vec & ~kill_match
      ) != '0))
  else $error("pb_svb %0d: skip of entry %0d reported with the wrong ending", CORE_ID, pf_id.entry);

  // A killed entry ended with its kill, so its skip reports nothing
  a_skip_killed_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    pf_skip && ((pf_entry_vec & killed_r) != '0) |-> !end_nxt[END_SKIPPED].valid &&
      !end_nxt[END_DROPPED].valid &&
      !(end_nxt[END_INVALIDATED].valid && end_nxt[END_INVALIDATED].entry == pf_id.entry))
  else $error("pb_svb %0d: skip of killed entry %0d reported an ending", CORE_ID, pf_id.entry);

  a_skip_claimed_resend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    pf_skip && (skip_claimed != '0) |-> drop_resend && end_nxt[END_DROPPED].valid &&
      !end_nxt[END_SKIPPED].valid)
  else $error("pb_svb %0d: claimed entry %0d skipped without a resend", CORE_ID, pf_id.entry);

  a_skip_data_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    end_nxt[END_SKIPPED].valid |-> pf_skip)
  else $error("pb_svb %0d: skipped ending without a skip on the lane", CORE_ID);

  // A resent fetch is held until the port takes it
  a_retry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !check_en_r)
    o_retry_valid && !i_retry_ready |=> o_retry_valid && $stable(
      o_retry
  ))
  else $error("pb_svb %0d: retry dropped or changed before it was taken", CORE_ID);
`endif

endmodule
