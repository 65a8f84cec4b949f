// Streaming testbench model

// The model mixes int counters with enum and field widths on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package pb_stream_tb_pkg;
  import pb_pkg::*;

  localparam int LINES_PER_LOG_WAY = NUM_BANKS * SETS_PER_BANK;
  localparam int MAX_REPORTS = 40;
  localparam int MAX_ERRORS = 200;
  localparam int END_WINDOW = 8;
  localparam int ENABLE_SLACK = 3;
  localparam int READ_SLACK = 2;
  localparam int POINTER_SLACK = 16;
  // Cycles after a stream pauses, resumes or ends in which the engine may still see it as before
  localparam int QUIET_SLACK = 6;
  // Cycles from a pointer to the end of its share lookup
  localparam int SETUP_CYCLES = 1;
  // Cycles from a pointer to its first log read on a free channel
  localparam int FIRST_READ_CYCLES = 1;
  localparam int LOOKUP_MISS = 0;
  localparam int LOOKUP_HIT = 1;
  localparam int LOOKUP_CLAIM = 2;

  typedef logic [LINE_W-1:0] pb_log_data_t;
  typedef logic [GRANULES_PER_LINE-1:0] pb_line_poison_t;

  // Errors and progress
  class pb_stream_report;
    static int errors = 0;
    static longint cycle = 0;
    static bit trace = 0;

    static function void note(string message);
      if (trace) $display("[%0d] %s", cycle, message);
    endfunction

    static function void error(string message);
      errors++;
      if (errors <= MAX_REPORTS) begin
        $display("ERROR %0t cycle %0d: %s", $time, cycle, message);
      end

      // Stop a run that has failed many times over, which a planted fault otherwise keeps going
      if (errors == MAX_ERRORS) begin
        $display("FAIL: stopped after %0d errors, the first is shown above", errors);
        $fatal(1, "stopped after %0d errors", errors);
      end
    endfunction

    static function void info(string message);
      $display("[%0d] %s", cycle, message);
    endfunction
  endclass

  // Everything seen at the pair's ports in one cycle
  typedef struct {
    bit rst_n;
    bit stream_en;
    bit kill_valid;
    pb_line_addr_t kill_addr;
    bit lookup_valid;
    int lookup_id;
    pb_line_addr_t lookup_addr;
    bit lookup_next_line;
    bit hit;
    bit claim;
    bit deliver_ready;
    bit deliver_valid;
    bit beat_valid;
    pb_fetch_rsp_t beat;
    bit retry_valid;
    pb_fetch_req_t retry;
    bit retry_ready;
    bit pf_valid;
    pb_lane_beat_t pf_beat;
    bit alloc_valid;
    pb_line_addr_t alloc_addr;
    int alloc_stream;
    int alloc_gen;
    bit alloc_ready;
    int alloc_entry;
    pb_line_addr_t probe_addr;
    bit probe_hit;
    pb_svb_end_t end_report[SVB_END_KINDS];
    pb_core_events_t svb_events;
    pb_core_events_t engine_events;
    bit fetch_ptr_valid;
    pb_line_addr_t fetch_ptr_addr;
    pb_idx_ptr_t fetch_ptr;
    bit low_valid;
    pb_bank_req_t low_req;
    bit low_ready;
  } pb_stream_cycle_t;

  // Log shares, windows and the contents of the log lines
  class pb_log_model;
    pb_log_share_t shares[NUM_CORES];
    pb_log_window_t windows[NUM_CORES];
    logic [1:0] log_ways;
    pb_log_data_t image[int];
    bit bad[int];
    longint changed_cycle;

    function new();
      clear();
    endfunction

    function void clear();
      for (int c = 0; c < NUM_CORES; c++) begin
        shares[c] = '0;
        windows[c] = '0;
      end
      log_ways = 2'd0;
      image.delete();
      bad.delete();
      changed_cycle = pb_stream_report::cycle;
    endfunction

    function int capacity();
      return int'(log_ways) * LINES_PER_LOG_WAY;
    endfunction

    // Pack one log line
    static function pb_log_data_t make_line(pb_line_addr_t addrs[LOG_ENTRIES_PER_LINE],
                                            bit hits[LOG_ENTRIES_PER_LINE], int core, bit lap);
      pb_log_data_t line;
      line = '0;
      for (int k = 0; k < LOG_ENTRIES_PER_LINE; k++) begin
        line[LOG_ENTRY_W*k+1+:LINE_ADDR_W] = addrs[k];
        line[LOG_ENTRY_W*k] = hits[k];
      end
      line[LOG_CORE_LSB+:CORE_W] = CORE_W'(core);
      line[LOG_LAP_BIT] = lap;
      return line;
    endfunction

    static function pb_line_addr_t entry_addr(pb_log_data_t line, int slot);
      return line[LOG_ENTRY_W*slot+1+:LINE_ADDR_W];
    endfunction

    static function bit entry_hit(pb_log_data_t line, int slot);
      return line[LOG_ENTRY_W*slot];
    endfunction

    static function int line_core(pb_log_data_t line);
      return int'(line[LOG_CORE_LSB+:CORE_W]);
    endfunction

    static function bit line_lap(pb_log_data_t line);
      return line[LOG_LAP_BIT];
    endfunction

    function pb_log_data_t read_line(int line);
      if (image.exists(line)) return image[line];
      return '0;
    endfunction

    // Lowest-numbered core whose share holds the line, or -1
    function int share_of(int line);
      for (int c = 0; c < NUM_CORES; c++) begin
        if (shares[c].lines != 0 && line >= int'(shares[c].base) &&
            line < int'(shares[c].base) + int'(shares[c].lines)) begin
          return c;
        end
      end
      return -1;
    endfunction

    function bit share_usable(int core);
      return shares[core].lines != 0 &&
          int'(shares[core].base) + int'(shares[core].lines) <= capacity();
    endfunction

    // Readability of an offset in a share, from the owner's window
    function bit readable(int core, int offset);
      pb_log_window_t w;
      int ack;
      int pack;
      bit in_flight;
      w = windows[core];
      if (!share_usable(core) || !w.active) return 0;
      ack = int'(w.ack_ptr);
      pack = int'(w.pack_ptr);
      in_flight = (ack <= pack) ? (offset >= ack && offset <= pack) : (offset >= ack || offset <= pack);
      if (in_flight) return 0;
      return w.wrapped || offset < ack;
    endfunction

    function bit recently_changed();
      return pb_stream_report::cycle - changed_cycle < 8;
    endfunction
  endclass

  // SVB entry as the model sees it
  typedef enum int {
    ENTRY_INVALID,
    ENTRY_PENDING,
    ENTRY_VALID,
    ENTRY_CLAIMED,
    ENTRY_KILLED
  } pb_entry_state_e;

  typedef struct {
    pb_entry_state_e state;
    pb_line_addr_t addr;
    int stream;
    int gen;
    pb_log_data_t data;
    pb_line_poison_t poison;
    bit beat0_seen;
    bit data_done;
    int fetch_id;
    bit next_line;
    longint alloc_cycle;
    longint fill_cycle;
    longint done_cycle;
    int occupancy;
  } pb_entry_t;

  // A line reserved in the ordered queue, waiting for its beats
  typedef struct {
    bit known;
    int entry;
    int fetch_id;
    pb_log_data_t data;
    pb_line_poison_t poison;
    longint reserve_cycle;
    bit is_hit;
    int beats_seen;
    longint beat0_cycle;
  } pb_reserved_t;

  typedef struct {
    int kind;
    int stream;
    int gen;
    int entry;
    longint cycle;
    int occupancy;
  } pb_ending_t;

  typedef struct {
    int stream;
    int gen;
    int entry;
    pb_line_addr_t addr;
    longint cycle;
    bit start;
  } pb_expected_prefetch_t;

  typedef struct {
    pb_line_addr_t addr;
    bit hit;
    bit first;
    longint push_cycle;
  } pb_fifo_entry_t;

  typedef enum int {
    OCC_CHECK,
    OCC_RUN,
    OCC_ENDED,
    OCC_DEAD
  } pb_occ_phase_e;

  // One occupancy of a stream, from allocation to replacement
  class pb_stream_occ;
    int number;
    int stream;
    int candidates[$];
    int gen;
    pb_occ_phase_e phase;
    longint alloc_cycle;
    longint dead_cycle;
    longint last_active;
    pb_line_addr_t miss_addr;
    int first_line;
    int slot;
    int owner;
    int base;
    int lines;
    int offset;
    bit expected_lap;
    pb_fifo_entry_t fifo[$];
    bit read_outstanding;
    bit read_needed;
    int read_line;
    int read_offset;
    bit read_lap;
    bit read_seen_first;
    int ahead;
    bit paused;
    int paused_entry;
    bit paused_for_good;
    bit range_possible;
    bit draining;
    int issued;
    pb_stream_occ replaced_by;
    longint range_cycle;
    bit quiet_last;
    longint quiet_change;
    bit uncertain;
    bit open_choice;
    int start_marks;
    longint first_read_cycle;

    function new(int number);
      this.number = number;
      stream = -1;
      gen = -1;
      phase = OCC_CHECK;
      read_outstanding = 0;
      read_needed = 0;
      read_seen_first = 0;
      ahead = 0;
      paused = 0;
      paused_for_good = 0;
      range_possible = 0;
      draining = 0;
      issued = 0;
      range_cycle = -1000;
      quiet_last = 0;
      quiet_change = -1000;
      uncertain = 0;
      open_choice = 0;
      start_marks = 0;
      first_read_cycle = -1;
    endfunction

    function string name();
      return $sformatf("stream %0d (occupancy %0d, gen %0d)", stream, number, gen);
    endfunction
  endclass

  // Reference model of the SVB and the stream engine of one core
  class pb_stream_ref;
    int core_id;
    pb_log_model log;

    // SVB state
    pb_entry_t entries[SVB_BLOCKS];
    bit touched[SVB_BLOCKS];
    bit delivering[SVB_BLOCKS];
    pb_entry_state_e start_state[SVB_BLOCKS];
    pb_reserved_t reserved[$];
    longint last_beat_cycle;
    pb_fetch_req_t retries[$];
    bit retry_held;
    pb_fetch_req_t retry_last;
    pb_ending_t expected_ends[$];
    pb_ending_t seen_ends[$];
    longint present_until[pb_line_addr_t];
    // Lines of the last lookups, which the engine skips, and when each left that window
    pb_line_addr_t recent_lookups[$];
    bit recent_removed[$];
    longint recent_until[pb_line_addr_t];

    // Stream state
    pb_stream_occ occ_by_stream[STREAMS];
    pb_stream_occ previous[STREAMS];
    pb_stream_occ unbound[$];
    pb_stream_occ dead_unbound[$];
    pb_stream_occ range_ended[$];
    pb_stream_occ all_occs[$];
    bit never_used[STREAMS];
    int gen_known[STREAMS];
    bit read_busy[STREAMS];
    pb_stream_occ read_owner[STREAMS];
    pb_expected_prefetch_t expected_prefetches[$];
    bit low_held;
    bit held_pointer;
    pb_line_addr_t held_addr;
    pb_idx_ptr_t held_ptr;
    pb_bank_req_t low_last;
    longint low_valid_since;
    longint stream_en_low_since;
    bit stream_en_last;
    int occ_count;
    int log_beat0_valid;
    pb_lane_beat_t log_beat0;

    // Counts from the model, with pulses a reset may have cut off
    int reset_slack;
    bit last_rst_n;
    int n_gen_alias;
    int n_hit;
    int n_claim;
    int n_end[SVB_END_KINDS];
    int n_alloc_stream;
    int n_prefetch;
    int n_log_read;
    int n_log_bad_current;
    int n_log_bad_any;
    int n_end_check;
    int n_end_bad;
    int n_end_order;
    int n_end_range;
    int n_end_either;
    int n_range_possible;
    int n_skip_inferred;
    int n_skip_leftover;
    int n_beats;
    int n_retries;
    int n_delivered;
    int n_bank_skip;
    int n_uncertain;
    int n_line_open;
    int n_start_read;
    int n_start_prefetch;
    int n_first_read;
    longint first_read_min;
    longint first_read_max;

    // Counts of pulses seen
    int seen_svb_hit;
    int seen_svb_claim;
    int seen_consumed;
    int seen_discarded;
    int seen_invalidated;
    int seen_dropped;
    int seen_end_kind[SVB_END_KINDS];
    int seen_stream_alloc;
    int seen_end_check;
    int seen_end_bad;
    int seen_end_order;
    int seen_end_range;
    int seen_prefetch_issued;
    int seen_prefetch_skipped;
    int seen_log_read;
    int seen_log_bad;

    function new(int core_id, pb_log_model log);
      this.core_id = core_id;
      this.log = log;
      reset();
      clear_counts();
    endfunction

    function void clear_counts();
      n_hit = 0;
      n_claim = 0;
      reset_slack = 0;
      n_gen_alias = 0;
      for (int k = 0; k < SVB_END_KINDS; k++) begin
        n_end[k] = 0;
        seen_end_kind[k] = 0;
      end
      n_alloc_stream = 0;
      n_prefetch = 0;
      n_log_read = 0;
      n_log_bad_current = 0;
      n_log_bad_any = 0;
      n_end_check = 0;
      n_end_bad = 0;
      n_end_order = 0;
      n_end_range = 0;
      n_end_either = 0;
      n_range_possible = 0;
      n_skip_inferred = 0;
      n_skip_leftover = 0;
      n_beats = 0;
      n_retries = 0;
      n_delivered = 0;
      n_bank_skip = 0;
      n_uncertain = 0;
      n_line_open = 0;
      n_start_read = 0;
      n_start_prefetch = 0;
      n_first_read = 0;
      first_read_min = -1;
      first_read_max = -1;
      seen_svb_hit = 0;
      seen_svb_claim = 0;
      seen_consumed = 0;
      seen_discarded = 0;
      seen_invalidated = 0;
      seen_dropped = 0;
      seen_stream_alloc = 0;
      seen_end_check = 0;
      seen_end_bad = 0;
      seen_end_order = 0;
      seen_end_range = 0;
      seen_prefetch_issued = 0;
      seen_prefetch_skipped = 0;
      seen_log_read = 0;
      seen_log_bad = 0;
    endfunction

    // Reset: every entry, stream and expectation is forgotten
    function void reset();
      for (int e = 0; e < SVB_BLOCKS; e++) begin
        delivering[e] = 0;
        entries[e].occupancy = -1;
        entries[e].state = ENTRY_INVALID;
        entries[e].addr = '0;
        entries[e].alloc_cycle = 0;
        entries[e].fill_cycle = 0;
        entries[e].beat0_seen = 0;
        entries[e].data_done = 0;
      end
      reserved.delete();
      retries.delete();
      retry_held = 0;
      expected_ends.delete();
      seen_ends.delete();
      present_until.delete();
      recent_lookups.delete();
      recent_removed.delete();
      recent_until.delete();
      for (int s = 0; s < STREAMS; s++) begin
        if (occ_by_stream[s] != null) leftover(occ_by_stream[s]);
        occ_by_stream[s] = null;
        previous[s] = null;
        never_used[s] = 1;
        gen_known[s] = -1;
        read_busy[s] = 0;
        read_owner[s] = null;
      end
      foreach (unbound[i]) leftover(unbound[i]);
      unbound.delete();
      dead_unbound.delete();
      range_ended.delete();
      all_occs.delete();
      expected_prefetches.delete();
      low_held = 0;
      held_pointer = 0;
      last_beat_cycle = -10;
      stream_en_low_since = -1000;
      stream_en_last = 1;
      log_beat0_valid = 0;
    endfunction

    // Entries a stream left unissued may have been skipped
    function void leftover(pb_stream_occ occ);
      n_skip_leftover += occ.fifo.size();
      occ.fifo.delete();
    endfunction

    // SVB queries for the stimulus

    function int find_entry(pb_line_addr_t addr, bit with_killed = 0);
      for (int e = 0; e < SVB_BLOCKS; e++) begin
        if (entries[e].state inside {ENTRY_VALID, ENTRY_PENDING, ENTRY_CLAIMED} &&
            entries[e].addr == addr) begin
          return e;
        end
        if (with_killed && entries[e].state == ENTRY_KILLED && entries[e].addr == addr) return e;
      end
      return -1;
    endfunction

    function int count_state(pb_entry_state_e state);
      int count = 0;
      for (int e = 0; e < SVB_BLOCKS; e++) if (entries[e].state == state) count++;
      return count;
    endfunction

    function bit delivery_unresolved();
      foreach (reserved[i]) if (!reserved[i].known) return 1;
      return 0;
    endfunction

    function bit line_present(pb_line_addr_t addr);
      return find_entry(addr) >= 0;
    endfunction

    // The line was in the SVB at some time since the cycle given
    function bit skippable(pb_line_addr_t addr, longint since);
      if (line_present(addr)) return 1;
      foreach (recent_lookups[i]) if (recent_lookups[i] == addr && !recent_removed[i]) return 1;
      if (recent_until.exists(addr) && recent_until[addr] >= since - 1) return 1;
      return present_until.exists(addr) && present_until[addr] >= since - 1;
    endfunction

    // The core looked the line up since the cycle given, or it is still in the filter
    function bit looked_up_since(pb_line_addr_t addr, longint since);
      foreach (recent_lookups[i]) if (recent_lookups[i] == addr && !recent_removed[i]) return 1;
      return recent_until.exists(addr) && recent_until[addr] >= since - 1;
    endfunction

    // A skipped entry with a clear hit bit holds the stream until the core looks its line up
    function bit skip_paused(pb_stream_occ occ);
      foreach (occ.fifo[i]) begin
        if (!skippable(occ.fifo[i].addr, occ.fifo[i].push_cycle)) return 0;
        if (!occ.fifo[i].hit && !looked_up_since(occ.fifo[i].addr, occ.fifo[i].push_cycle)) return 1;
      end
      return 0;
    endfunction

    // Keep the lines of the last lookups as the engine's filter of recent fetches does
    function void note_lookup(pb_line_addr_t addr);
      recent_lookups.push_back(addr);
      recent_removed.push_back(0);
      if (recent_lookups.size() > pb_stream_pkg::RECENT_FETCHES) begin
        if (!recent_removed.pop_front()) recent_until[recent_lookups.pop_front()] = pb_stream_report::cycle;
        else void'(recent_lookups.pop_front());
      end
    endfunction

    // A kill takes the line out of the filter, keeping its slot
    function void note_kill(pb_line_addr_t addr);
      foreach (recent_lookups[i]) begin
        if (recent_lookups[i] == addr && !recent_removed[i]) begin
          recent_removed[i] = 1;
          recent_until[addr] = pb_stream_report::cycle;
        end
      end
    endfunction

    function void note_presence();
      for (int e = 0; e < SVB_BLOCKS; e++) begin
        if (entries[e].state inside {ENTRY_VALID, ENTRY_PENDING, ENTRY_CLAIMED}) begin
          present_until[entries[e].addr] = pb_stream_report::cycle;
        end
      end
    endfunction

    function string entry_text(int e);
      return $sformatf("entry %0d (line %h, stream %0d gen %0d, state %s)", e, entries[e].addr,
                       entries[e].stream, entries[e].gen, entries[e].state.name());
    endfunction

    // Endings expected from the SVB
    function void expect_end(int kind, int e);
      pb_ending_t ending;
      ending.kind = kind;
      ending.stream = entries[e].stream;
      ending.gen = entries[e].gen;
      ending.entry = e;
      ending.cycle = pb_stream_report::cycle;
      ending.occupancy = entries[e].occupancy;
      expected_ends.push_back(ending);
      n_end[kind]++;
    endfunction

    function void expect_retry(int e);
      pb_fetch_req_t retry;
      // A resend carries no victim, because the claim's promotion named it
      retry = '0;
      retry.id = FETCH_ID_W'(entries[e].fetch_id);
      retry.addr = entries[e].addr;
      retry.next_line = entries[e].next_line;
      retries.push_back(retry);
      n_retries++;
    endfunction

    function void touch(int e);
      touched[e] = 1;
    endfunction

    // One cycle of the whole pair
    function void trace_cycle(pb_stream_cycle_t c);
      if (c.kill_valid) pb_stream_report::note($sformatf("kill %h", c.kill_addr));
      if (c.lookup_valid) begin
        pb_stream_report::note($sformatf("lookup %h id %0d nl %0b: hit %0b claim %0b", c.lookup_addr,
                                         c.lookup_id, c.lookup_next_line, c.hit, c.claim));
      end
      if (c.deliver_valid && c.deliver_ready) pb_stream_report::note("deliver reserved");
      if (c.beat_valid) pb_stream_report::note($sformatf("beat %0d id %0d", c.beat.beat, c.beat.id));
      if (c.retry_valid && c.retry_ready) begin
        pb_stream_report::note($sformatf("resend id %0d %h", c.retry.id, c.retry.addr));
      end
      if (c.pf_valid) begin
        pb_stream_report::note($sformatf("lane %s id %h addr %h beat %0d bad %0b", c.pf_beat.kind.name(),
                                         c.pf_beat.id, c.pf_beat.addr, c.pf_beat.beat,
                                         c.pf_beat.log_bad));
      end
      if (c.alloc_valid) begin
        pb_stream_report::note($sformatf("alloc %h stream %0d gen %0d ready %0b entry %0d",
                                         c.alloc_addr, c.alloc_stream, c.alloc_gen, c.alloc_ready,
                                         c.alloc_entry));
      end
      if (c.alloc_valid || c.engine_events.prefetch_skipped) begin
        pb_stream_report::note($sformatf("probe %h hit %0b skip %0b", c.probe_addr, c.probe_hit,
                                         c.engine_events.prefetch_skipped));
      end
      if (c.low_valid && c.low_ready) begin
        pb_stream_report::note($sformatf("low %s id %h addr %h line %0d", c.low_req.op.name(),
                                         c.low_req.id, c.low_req.addr, c.low_req.log_line));
      end
      for (int k = 0; k < SVB_END_KINDS; k++) begin
        if (c.end_report[k].valid) begin
          pb_stream_report::note($sformatf("end %s entry %0d stream %0d gen %0d", end_name(k),
                                           c.end_report[k].entry, c.end_report[k].stream,
                                           c.end_report[k].gen));
        end
      end
      if (c.fetch_ptr_valid) begin
        pb_stream_report::note($sformatf("pointer %h line %0d slot %0d", c.fetch_ptr_addr,
                                         c.fetch_ptr.line, c.fetch_ptr.slot));
      end
      if (c.engine_events & ~pb_core_events_t'(0)) begin
        pb_stream_report::note($sformatf("engine events %b", c.engine_events));
      end
    endfunction

    function void step(pb_stream_cycle_t c);
      if (pb_stream_report::trace && c.rst_n) trace_cycle(c);
      if (!c.rst_n && last_rst_n) reset_slack += 2;
      last_rst_n = c.rst_n;
      if (!c.rst_n) begin
        reset();
        return;
      end
      for (int e = 0; e < SVB_BLOCKS; e++) begin
        touched[e] = 0;
        start_state[e] = entries[e].state;
      end
      step_svb(c);
      step_endings(c);
      step_engine(c);
      count_events(c);
      note_presence();
      note_quiet();
    endfunction

    // SVB side: kill, prefetch lane, lookup, delivery, allocation
    function void step_svb(pb_stream_cycle_t c);
      int kill_entry;
      int lookup_entry;
      int pf_entry;
      bit pf_completes;
      bit pf_drops;
      int allowed[$];
      int seen;
      bit alloc_same_line;

      // Apply the kill first
      kill_entry = -1;
      if (c.kill_valid) begin
        note_kill(c.kill_addr);
        kill_entry = find_entry(c.kill_addr);
        if (kill_entry >= 0) begin
          touch(kill_entry);
          case (entries[kill_entry].state)
            ENTRY_VALID: begin
              expect_end(END_INVALIDATED, kill_entry);
              entries[kill_entry].state = ENTRY_INVALID;
            end
            ENTRY_PENDING: begin
              expect_end(END_INVALIDATED, kill_entry);
              entries[kill_entry].state = ENTRY_KILLED;
            end
            ENTRY_CLAIMED: begin
              expect_end(END_INVALIDATED, kill_entry);
              expect_retry(kill_entry);
              entries[kill_entry].state = entries[kill_entry].data_done ? ENTRY_INVALID : ENTRY_KILLED;
            end
            default: ;
          endcase
        end
      end

      // Find what the prefetch lane does this cycle
      pf_entry = -1;
      pf_completes = 0;
      pf_drops = 0;
      if (c.pf_valid && c.pf_beat.kind inside {LB_PREFETCH_DATA, LB_PREFETCH_DROP, LB_PREFETCH_SKIP}) begin
        pb_prefetch_id_t id;
        id = pb_prefetch_id_t'(c.pf_beat.id);
        pf_entry = int'(id.entry);
        pf_completes = c.pf_beat.kind == LB_PREFETCH_DATA && c.pf_beat.beat;
        pf_drops = c.pf_beat.kind inside {LB_PREFETCH_DROP, LB_PREFETCH_SKIP};
      end

      // Check the lookup against the state after the kill
      alloc_same_line = c.alloc_valid && c.alloc_ready && c.alloc_addr == c.lookup_addr;
      lookup_entry = -1;
      if (c.lookup_valid) begin
        note_lookup(c.lookup_addr);
        lookup_entry = find_entry(c.lookup_addr);
        allowed.delete();
        if (lookup_entry < 0) begin
          allowed.push_back(LOOKUP_MISS);
          if (alloc_same_line) allowed.push_back(LOOKUP_CLAIM);
        end else begin
          case (entries[lookup_entry].state)
            ENTRY_VALID: allowed.push_back(LOOKUP_HIT);
            ENTRY_PENDING: begin
              allowed.push_back(LOOKUP_CLAIM);
              if (pf_entry == lookup_entry && pf_completes) allowed.push_back(LOOKUP_HIT);
              if (pf_entry == lookup_entry && pf_drops) allowed.push_back(LOOKUP_MISS);
            end
            default: allowed.push_back(LOOKUP_MISS);
          endcase
        end
        if (c.hit && c.claim) begin
          pb_stream_report::error($sformatf("lookup of %h: o_hit and o_claim together", c.lookup_addr));
        end
        seen = c.hit ? LOOKUP_HIT : (c.claim ? LOOKUP_CLAIM : LOOKUP_MISS);
        if (!(seen inside {allowed})) begin
          pb_stream_report::error($sformatf(
              "lookup of %h id %0d%s: answer %s, expected %s%s", c.lookup_addr, c.lookup_id,
              c.kill_valid && c.kill_addr == c.lookup_addr ? " in the cycle of its kill" : "",
              answer_name(seen), answer_name(allowed[0]),
              lookup_entry >= 0 ? $sformatf(" from %s", entry_text(lookup_entry)) :
                                  " (no entry holds the line)"));
          seen = allowed[0];
        end
      end else if (c.hit || c.claim) begin
        pb_stream_report::error("o_hit or o_claim without a lookup");
      end

      // Apply the prefetch lane beat, which a claim of this cycle turns from a skip into a drop
      if (pf_entry >= 0) begin
        apply_pf(c, pf_entry, c.lookup_valid && seen == LOOKUP_CLAIM && lookup_entry == pf_entry);
      end

      // Apply the lookup
      if (c.lookup_valid && seen == LOOKUP_HIT) begin
        pb_reserved_t slot;
        n_hit++;
        touch(lookup_entry);
        slot.known = 1;
        slot.entry = lookup_entry;
        slot.fetch_id = c.lookup_id;
        slot.data = entries[lookup_entry].data;
        slot.poison = entries[lookup_entry].poison;
        slot.reserve_cycle = pb_stream_report::cycle;
        slot.is_hit = 1;
        slot.beats_seen = 0;
        reserved.push_back(slot);
        expect_end(END_CONSUMED, lookup_entry);
        entries[lookup_entry].state = ENTRY_INVALID;
      end else if (c.lookup_valid && seen == LOOKUP_CLAIM) begin
        n_claim++;
        if (lookup_entry >= 0) begin
          touch(lookup_entry);
          entries[lookup_entry].fetch_id = c.lookup_id;
          entries[lookup_entry].next_line = c.lookup_next_line;
          if (entries[lookup_entry].state == ENTRY_INVALID) begin
            // Dropped in the same cycle: the claim ends with a resend
            expect_retry(lookup_entry);
          end else begin
            entries[lookup_entry].state = ENTRY_CLAIMED;
          end
        end
      end

      // Delivery of a claimed entry
      if (c.deliver_valid) begin
        bit any_ready = 0;
        for (int e = 0; e < SVB_BLOCKS; e++) begin
          if (entries[e].state == ENTRY_CLAIMED && entries[e].data_done) any_ready = 1;
        end
        if (!any_ready) begin
          pb_stream_report::error("o_deliver_valid with no claimed entry holding its data");
        end
      end
      if (c.deliver_valid && c.deliver_ready) begin
        pb_reserved_t slot;
        int candidates[$];
        if (c.lookup_valid) pb_stream_report::error("bench: deliver_ready in a lookup cycle");
        slot.known = 0;
        slot.entry = -1;
        slot.reserve_cycle = pb_stream_report::cycle;
        slot.is_hit = 0;
        slot.beats_seen = 0;
        reserved.push_back(slot);

        // With one candidate the delivered entry is known at once, else at its beat 0
        for (int e = 0; e < SVB_BLOCKS; e++) begin
          if (entries[e].state == ENTRY_CLAIMED && entries[e].data_done) candidates.push_back(e);
        end
        if (candidates.size() == 1 && unresolved_deliveries() == 1) begin
          resolve_delivery(reserved.size() - 1, entries[candidates[0]].fetch_id);
        end
      end
      mark_delivering();

      // Beats toward the core name the entry a delivery took
      check_beats(c);
      mark_delivering();
      check_retry(c);

      // Allocation for the stream engine
      check_alloc(c);

      // Probe answer
      check_probe(c);
    endfunction

    static function string answer_name(int answer);
      case (answer)
        LOOKUP_HIT: return "hit";
        LOOKUP_CLAIM: return "claim";
        default: return "miss";
      endcase
    endfunction

    function void apply_pf(pb_stream_cycle_t c, int e, bit claimed_now);
      pb_entry_state_e state;
      state = entries[e].state;
      if (!(state inside {ENTRY_PENDING, ENTRY_CLAIMED, ENTRY_KILLED}) ||
          (c.pf_beat.kind == LB_PREFETCH_DATA && entries[e].data_done)) begin
        pb_stream_report::error($sformatf("bench: prefetch answer for %s", entry_text(e)));
        return;
      end
      touch(e);
      if (c.pf_beat.kind == LB_PREFETCH_DROP) begin
        case (state)
          ENTRY_PENDING: begin
            expect_end(END_DROPPED, e);
            entries[e].state = ENTRY_INVALID;
          end
          ENTRY_CLAIMED: begin
            expect_end(END_DROPPED, e);
            expect_retry(e);
            entries[e].state = ENTRY_INVALID;
          end
          default: entries[e].state = ENTRY_INVALID;
        endcase
        return;
      end

      // A skip frees the entry: a pending block ends skipped, a claimed one as a drop with its
      // fetch resent, and a killed one has ended already
      if (c.pf_beat.kind == LB_PREFETCH_SKIP) begin
        n_bank_skip++;
        case (state)
          ENTRY_PENDING: begin
            expect_end(claimed_now ? END_DROPPED : END_SKIPPED, e);
            entries[e].state = ENTRY_INVALID;
          end
          ENTRY_CLAIMED: begin
            expect_end(END_DROPPED, e);
            expect_retry(e);
            entries[e].state = ENTRY_INVALID;
          end
          default: entries[e].state = ENTRY_INVALID;
        endcase
        return;
      end
      if (!c.pf_beat.beat) begin
        entries[e].data[0+:BEAT_W] = c.pf_beat.data;
        entries[e].poison[0+:GRANULES_PER_BEAT] = c.pf_beat.poison;
        entries[e].beat0_seen = 1;
        return;
      end
      entries[e].data[BEAT_W+:BEAT_W] = c.pf_beat.data;
      entries[e].poison[GRANULES_PER_BEAT+:GRANULES_PER_BEAT] = c.pf_beat.poison;
      entries[e].data_done = 1;
      entries[e].done_cycle = pb_stream_report::cycle;
      case (state)
        ENTRY_PENDING: begin
          entries[e].state = ENTRY_VALID;
          entries[e].fill_cycle = pb_stream_report::cycle;
        end
        ENTRY_KILLED: entries[e].state = ENTRY_INVALID;
        default: ;
      endcase
    endfunction

    // Least recently used valid entries, by allocation and by fill
    function void lru_valid(output int by_alloc, output int by_fill);
      by_alloc = -1;
      by_fill = -1;
      for (int e = 0; e < SVB_BLOCKS; e++) begin
        if (start_state[e] != ENTRY_VALID || entries[e].state != ENTRY_VALID || touched[e]) continue;
        if (by_alloc < 0 || entries[e].alloc_cycle < entries[by_alloc].alloc_cycle) by_alloc = e;
        if (by_fill < 0 || entries[e].fill_cycle < entries[by_fill].fill_cycle) by_fill = e;
      end
    endfunction

    function void check_alloc(pb_stream_cycle_t c);
      int stable;
      int free_at_start;
      int by_alloc;
      int by_fill;
      bit allowed;
      int e;
      int other;

      // Ready whenever an invalid or valid entry exists
      stable = 0;
      free_at_start = 0;
      for (int i = 0; i < SVB_BLOCKS; i++) begin
        if (start_state[i] inside {ENTRY_INVALID, ENTRY_VALID}) free_at_start++;
        if (start_state[i] inside {ENTRY_INVALID, ENTRY_VALID} && !touched[i]) stable++;
      end
      if (stable > 0 && !c.alloc_ready) begin
        pb_stream_report::error($sformatf("o_alloc_ready low with %0d invalid or valid entries",
                                          stable));
      end
      if (free_at_start == 0 && c.alloc_ready && count_state(ENTRY_INVALID) == 0 &&
          count_state(ENTRY_VALID) == 0) begin
        pb_stream_report::error("o_alloc_ready high with every entry pending, claimed or killed");
      end
      if (!(c.alloc_valid && c.alloc_ready)) return;

      // An allocation into an entry being delivered names the delivered entry
      e = c.alloc_entry;
      if (delivering[e]) begin
        foreach (reserved[i]) begin
          if (!reserved[i].known && !reserved[i].is_hit) begin
            resolve_delivery(i, entries[e].fetch_id);
            start_state[e] = ENTRY_INVALID;
            break;
          end
        end
      end

      // Choice: an invalid entry first, else the least recently used valid one
      lru_valid(by_alloc, by_fill);
      allowed = 0;
      if (start_state[e] == ENTRY_INVALID || (touched[e] && entries[e].state == ENTRY_INVALID)) begin
        allowed = 1;
      end else if (start_state[e] == ENTRY_VALID) begin
        bit any_invalid = 0;
        for (int i = 0; i < SVB_BLOCKS; i++) if (start_state[i] == ENTRY_INVALID) any_invalid = 1;
        allowed = !any_invalid && (e == by_alloc || e == by_fill || touched[e]);
      end
      if (!allowed) begin
        pb_stream_report::error($sformatf(
            "allocation for line %h chose %s, expected %s", c.alloc_addr, entry_text(e),
            count_state(ENTRY_INVALID) > 0 ? "an invalid entry" :
            $sformatf("least recently used valid entry %0d or %0d", by_alloc, by_fill)));
      end
      other = find_entry(c.alloc_addr);
      if (other >= 0 && other != e && !delivering[other]) begin
        pb_stream_report::error($sformatf("allocation for line %h while %s holds it", c.alloc_addr,
                                          entry_text(other)));
      end
      case (entries[e].state)
        ENTRY_VALID: expect_end(END_DISCARDED, e);
        ENTRY_INVALID: ;
        default:
        pb_stream_report::error($sformatf("allocation replaced %s", entry_text(e)));
      endcase
      touch(e);
      entries[e].state = ENTRY_PENDING;
      entries[e].addr = c.alloc_addr;
      entries[e].stream = c.alloc_stream;
      entries[e].gen = c.alloc_gen;
      entries[e].data = '0;
      entries[e].poison = '0;
      entries[e].beat0_seen = 0;
      entries[e].data_done = 0;
      entries[e].alloc_cycle = pb_stream_report::cycle;
      entries[e].fill_cycle = pb_stream_report::cycle;
      entries[e].occupancy = -1;

      // A lookup of the same line in this cycle may have claimed it
      if (c.lookup_valid && c.claim && c.lookup_addr == c.alloc_addr) begin
        entries[e].state = ENTRY_CLAIMED;
        entries[e].fetch_id = c.lookup_id;
        entries[e].next_line = c.lookup_next_line;
      end
    endfunction

    function void check_probe(pb_stream_cycle_t c);
      bit expected;
      bit unsure;
      expected = 0;
      unsure = 0;
      for (int e = 0; e < SVB_BLOCKS; e++) begin
        if (start_state[e] inside {ENTRY_VALID, ENTRY_PENDING, ENTRY_CLAIMED} &&
            entries[e].addr == c.probe_addr) begin
          expected = 1;
          if (touched[e]) unsure = 1;
        end
        if ((touched[e] || delivering[e]) && entries[e].addr == c.probe_addr) unsure = 1;
      end
      if (c.alloc_valid && c.alloc_addr == c.probe_addr && !expected) unsure = 1;
      if (!unsure && c.probe_hit != expected) begin
        pb_stream_report::error($sformatf("probe of line %h: o_probe_hit %0b, expected %0b",
                                          c.probe_addr, c.probe_hit, expected));
      end
    endfunction

    function void check_beats(pb_stream_cycle_t c);
      int head;
      longint bound;
      head = -1;
      foreach (reserved[i]) begin
        if (reserved[i].beats_seen < 2) begin
          head = i;
          break;
        end
      end

      // Beat 1 follows beat 0 at once
      if (head >= 0 && reserved[head].beats_seen == 1 && !c.beat_valid) begin
        pb_stream_report::error($sformatf("fetch id %0d: beat 1 missing the cycle after beat 0",
                                          reserved[head].fetch_id));
        reserved[head].beats_seen = 2;
      end
      if (!c.beat_valid) begin
        if (head >= 0 && reserved[head].beats_seen == 0) begin
          bound = reserved[head].reserve_cycle + 2;
          if (last_beat_cycle + 1 > bound) bound = last_beat_cycle + 1;
          if (pb_stream_report::cycle == bound + 1) begin
            pb_stream_report::error($sformatf(
                "line reserved in cycle %0d (%s): beat 0 not sent by cycle %0d",
                reserved[head].reserve_cycle, reserved[head].is_hit ? "hit" : "claimed data",
                bound));
          end
        end
        return;
      end
      if (head < 0) begin
        pb_stream_report::error($sformatf("beat for fetch id %0d with no line reserved",
                                          c.beat.id));
        return;
      end
      if (c.beat.beat != reserved[head].beats_seen[0]) begin
        pb_stream_report::error($sformatf("fetch id %0d: beat %0d where beat %0d was due", c.beat.id,
                                          c.beat.beat, reserved[head].beats_seen));
      end

      // Beat 0: latency, and which claimed entry is delivered
      if (reserved[head].beats_seen == 0) begin
        bound = reserved[head].reserve_cycle + 2;
        if (last_beat_cycle + 1 > bound) bound = last_beat_cycle + 1;
        if (pb_stream_report::cycle > bound ||
            pb_stream_report::cycle < reserved[head].reserve_cycle + 1) begin
          pb_stream_report::error($sformatf(
              "fetch id %0d: beat 0 in cycle %0d for a line reserved in cycle %0d, due by %0d",
              c.beat.id, pb_stream_report::cycle, reserved[head].reserve_cycle, bound));
        end
        reserved[head].beat0_cycle = pb_stream_report::cycle;
        if (!reserved[head].known) resolve_delivery(head, int'(c.beat.id));
      end
      reserved[head].beats_seen++;
      last_beat_cycle = pb_stream_report::cycle;
      n_beats++;

      // Contents
      if (reserved[head].known) begin
        if (int'(c.beat.id) != reserved[head].fetch_id) begin
          pb_stream_report::error($sformatf("beat %0d: id %0d, expected %0d", c.beat.beat,
                                            c.beat.id, reserved[head].fetch_id));
        end
        if (!c.beat.streamed) begin
          pb_stream_report::error($sformatf("fetch id %0d: SVB beat without streamed", c.beat.id));
        end
        if (c.beat.data !== reserved[head].data[BEAT_W*c.beat.beat+:BEAT_W]) begin
          pb_stream_report::error($sformatf(
              "fetch id %0d beat %0d (entry %0d): data differs from the prefetched line", c.beat.id,
              c.beat.beat, reserved[head].entry));
        end
        if (c.beat.poison !== reserved[head].poison[GRANULES_PER_BEAT*c.beat.beat+:GRANULES_PER_BEAT]) begin
          pb_stream_report::error($sformatf(
              "fetch id %0d beat %0d: poison %b, expected %b", c.beat.id, c.beat.beat,
              c.beat.poison, reserved[head].poison[GRANULES_PER_BEAT*c.beat.beat+:GRANULES_PER_BEAT]));
        end
      end
      if (reserved[head].beats_seen == 2) begin
        while (reserved.size() > 0 && reserved[0].beats_seen == 2) void'(reserved.pop_front());
      end
    endfunction

    function int unresolved_deliveries();
      int count = 0;
      foreach (reserved[i]) if (!reserved[i].known) count++;
      return count;
    endfunction

    // While a delivery is unresolved, any claimed entry with data may be the one
    function void mark_delivering();
      bit open;
      open = unresolved_deliveries() > 0;
      for (int e = 0; e < SVB_BLOCKS; e++) begin
        delivering[e] = open && entries[e].state == ENTRY_CLAIMED && entries[e].data_done;
      end
    endfunction

    // The beat names the fetch, and so the claimed entry delivered
    function void resolve_delivery(int head, int fetch_id);
      int e;
      e = -1;
      for (int i = 0; i < SVB_BLOCKS; i++) begin
        if (entries[i].state == ENTRY_CLAIMED && entries[i].data_done &&
            entries[i].fetch_id == fetch_id) begin
          e = i;
        end
      end

      if (e < 0) begin
        pb_stream_report::error($sformatf(
            "delivered beat for fetch id %0d, which no claimed entry with data holds", fetch_id));
        reserved[head].known = 0;
        return;
      end
      reserved[head].known = 1;
      reserved[head].entry = e;
      reserved[head].fetch_id = fetch_id;
      reserved[head].data = entries[e].data;
      reserved[head].poison = entries[e].poison;
      n_delivered++;
      begin
        pb_ending_t ending;
        ending.kind = END_CONSUMED;
        ending.stream = entries[e].stream;
        ending.gen = entries[e].gen;
        ending.entry = e;
        ending.cycle = reserved[head].reserve_cycle;
        ending.occupancy = entries[e].occupancy;
        expected_ends.push_back(ending);
        n_end[END_CONSUMED]++;
      end
      entries[e].state = ENTRY_INVALID;
      touch(e);
    endfunction

    function void check_retry(pb_stream_cycle_t c);
      int found;
      if (retry_held && (!c.retry_valid || c.retry != retry_last)) begin
        pb_stream_report::error("o_retry changed or dropped before i_retry_ready");
      end
      retry_held = c.retry_valid && !c.retry_ready;
      retry_last = c.retry;
      if (!(c.retry_valid && c.retry_ready)) return;
      found = -1;
      foreach (retries[i]) begin
        if (retries[i] == c.retry) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        pb_stream_report::error($sformatf("resend of fetch id %0d line %h next_line %0b not expected",
                                          c.retry.id, c.retry.addr, c.retry.next_line));
      end else begin
        retries.delete(found);
      end
    endfunction

    // Endings: each expected one is reported once, within a few cycles
    function void step_endings(pb_stream_cycle_t c);
      for (int k = 0; k < SVB_END_KINDS; k++) begin
        if (c.end_report[k].valid) begin
          pb_ending_t ending;
          ending.kind = k;
          ending.stream = int'(c.end_report[k].stream);
          ending.gen = int'(c.end_report[k].gen);
          ending.entry = int'(c.end_report[k].entry);
          ending.cycle = pb_stream_report::cycle;
          seen_ends.push_back(ending);
          seen_end_kind[k]++;
          engine_ending(ending);
        end
      end
      match_endings(0);
    endfunction

    function void match_endings(bit final_check);
      for (int i = 0; i < seen_ends.size(); i++) begin
        for (int j = 0; j < expected_ends.size(); j++) begin
          if (seen_ends[i].kind == expected_ends[j].kind &&
              seen_ends[i].entry == expected_ends[j].entry &&
              seen_ends[i].stream == expected_ends[j].stream &&
              seen_ends[i].gen == expected_ends[j].gen) begin
            seen_ends.delete(i);
            expected_ends.delete(j);
            i--;
            break;
          end
        end
      end
      while (seen_ends.size() > 0 &&
             (final_check || pb_stream_report::cycle - seen_ends[0].cycle > END_WINDOW)) begin
        pb_stream_report::error($sformatf(
            "ending %s of entry %0d (stream %0d gen %0d) in cycle %0d was not expected",
            end_name(seen_ends[0].kind), seen_ends[0].entry, seen_ends[0].stream, seen_ends[0].gen,
            seen_ends[0].cycle));
        void'(seen_ends.pop_front());
      end
      while (expected_ends.size() > 0 &&
             (final_check || pb_stream_report::cycle - expected_ends[0].cycle > END_WINDOW)) begin
        pb_stream_report::error($sformatf(
            "ending %s of entry %0d (stream %0d gen %0d) from cycle %0d never reported",
            end_name(expected_ends[0].kind), expected_ends[0].entry, expected_ends[0].stream,
            expected_ends[0].gen, expected_ends[0].cycle));
        void'(expected_ends.pop_front());
      end
    endfunction

    static function string end_name(int kind);
      case (kind)
        END_CONSUMED: return "consumed";
        END_DISCARDED: return "discarded";
        END_INVALIDATED: return "invalidated";
        END_SKIPPED: return "skipped";
        default: return "dropped";
      endcase
    endfunction

    // Stream engine side

    function void engine_ending(pb_ending_t ending);
      pb_stream_occ occ;
      int owner;
      occ = occ_by_stream[ending.stream];
      if (occ == null || occ.gen != ending.gen || occ.phase == OCC_DEAD) return;

      // A block of an occupant four replacements back carries the same generation
      owner = entries[ending.entry].occupancy;
      foreach (expected_ends[i]) begin
        if (expected_ends[i].kind == ending.kind && expected_ends[i].entry == ending.entry &&
            expected_ends[i].stream == ending.stream && expected_ends[i].gen == ending.gen) begin
          owner = expected_ends[i].occupancy;
          break;
        end
      end
      if (owner >= 0 && owner != occ.number) begin
        n_gen_alias++;
        pb_stream_report::note($sformatf("ending of entry %0d from occupancy %0d aliases %s",
                                         ending.entry, owner, occ.name()));
        return;
      end
      occ.ahead--;
      if (occ.ahead < 0) begin
        pb_stream_report::error($sformatf("%s: more endings than blocks issued", occ.name()));
        occ.ahead = 0;
      end
      if (ending.kind == END_CONSUMED) occ.last_active = pb_stream_report::cycle;
      // A skip ends the pause like a consumption, without making the stream more recent
      if (occ.paused && occ.paused_entry == ending.entry) begin
        if (ending.kind inside {END_CONSUMED, END_SKIPPED}) begin
          occ.paused = 0;
          occ.paused_for_good = 0;
        end else begin
          occ.paused_for_good = 1;
        end
      end
    endfunction

    function bit stream_enabled_long();
      return pb_stream_report::cycle - stream_en_low_since > ENABLE_SLACK || stream_en_last;
    endfunction

    function void step_engine(pb_stream_cycle_t c);
      if (c.stream_en != stream_en_last && !c.stream_en) begin
        stream_en_low_since = pb_stream_report::cycle;
      end
      stream_en_last = c.stream_en;

      // Issue of a prefetch: the SVB allocation, seen before a replacement in the same cycle
      if (c.alloc_valid && c.alloc_ready) issue(c);

      // Requests on the low channel
      check_low(c);

      // New stream from a pointer on the prefetch lane, then from one held a cycle, then from
      // the fetch data's. A fetch pointer that meets another waits a cycle in the engine.
      begin
        bit lane_pointer;
        bit data_pointer;
        bit was_held;
        lane_pointer = c.stream_en && c.pf_valid && c.pf_beat.kind == LB_POINTER &&
            c.pf_beat.idx_ptr.valid;
        data_pointer = c.stream_en && c.fetch_ptr_valid && c.fetch_ptr.valid;
        was_held = held_pointer && c.stream_en;
        if (lane_pointer) begin
          void'(allocate_stream(c.pf_beat.addr, c.pf_beat.idx_ptr));
        end else if (was_held) begin
          void'(allocate_stream(held_addr, held_ptr));
          held_pointer = 0;
        end
        if (data_pointer && (lane_pointer || was_held)) begin
          held_pointer = 1;
          held_addr = c.fetch_ptr_addr;
          held_ptr = c.fetch_ptr;
        end else if (data_pointer) begin
          void'(allocate_stream(c.fetch_ptr_addr, c.fetch_ptr));
        end
      end
      if (c.alloc_valid && !c.stream_en &&
          pb_stream_report::cycle - stream_en_low_since > ENABLE_SLACK) begin
        pb_stream_report::error("o_alloc_valid while streaming is disabled");
      end

      // Log data
      if (c.pf_valid && c.pf_beat.kind == LB_LOG_DATA) take_log_beat(c.pf_beat);

      // Decide when each live stream needs its next line
      for (int s = 0; s < STREAMS; s++) begin
        if (occ_by_stream[s] != null) plan_read(occ_by_stream[s]);
      end
    endfunction

    // A stream is not replaced in the cycle of its share lookup
    function bit stream_fresh(pb_stream_occ occ);
      longint age;
      if (occ == null) return 0;
      age = pb_stream_report::cycle - occ.alloc_cycle;
      return age >= 1 && age <= SETUP_CYCLES;
    endfunction

    // A stream is quiet while it is paused on a block or has ended
    function bit quiet_now(pb_stream_occ occ);
      if (occ.phase == OCC_ENDED) return 1;
      return occ.phase == OCC_RUN && occ.paused;
    endfunction

    // The engine may hold the next entry with a clear hit bit in its issue stages, paused on it,
    // before the model sees the allocation. With an entry waiting in the allocation stage, the
    // probe behind it may skip a later entry and pause on it.
    function bit may_pause_unseen(pb_stream_occ occ);
      bit staged;
      if (occ.phase != OCC_RUN || occ.paused) return 0;
      staged = 0;
      foreach (occ.fifo[i]) begin
        bit skip;
        skip = skippable(occ.fifo[i].addr, occ.fifo[i].push_cycle);
        if (!occ.fifo[i].hit && (!staged || skip)) return 1;
        if (!skip) begin
          if (staged) return 0;
          staged = 1;
        end
      end
      return 0;
    endfunction

    // Note when each stream last changed between quiet and streaming
    function void note_quiet();
      pb_stream_occ occs[$];
      for (int s = 0; s < STREAMS; s++) if (occ_by_stream[s] != null) occs.push_back(occ_by_stream[s]);
      foreach (unbound[i]) occs.push_back(unbound[i]);
      foreach (occs[i]) begin
        bit quiet;
        quiet = quiet_now(occs[i]);
        if (quiet != occs[i].quiet_last) begin
          occs[i].quiet_last = quiet;
          occs[i].quiet_change = pb_stream_report::cycle;
        end
      end
    endfunction

    // 0 streaming, 1 either, 2 quiet, as the engine may see the stream this cycle
    function int quiet_status(pb_stream_occ occ);
      if (occ.uncertain || pb_stream_report::cycle - occ.quiet_change <= QUIET_SLACK) return 1;
      if (occ.quiet_last) return 2;
      // A stream that found its next line unreadable may have ended already, and one that may
      // have skipped a line with a clear hit bit may wait on it
      if (occ.phase == OCC_RUN && (occ.draining || occ.range_possible || skip_paused(occ))) return 1;
      return may_pause_unseen(occ) ? 1 : 0;
    endfunction

    // Streams a new stream may replace: the least recently active quiet one, else the least
    // recently active one of all, over every way the engine may see the uncertain ones and every
    // stream that each occupant not yet tied to a stream may hold
    function void victims_of(pb_stream_occ holder[STREAMS], ref int streams[$],
                             ref pb_stream_occ objects[$], ref bit no_holder);
      int found[$];
      int oldest_sure;
      int oldest_all;
      int status[STREAMS];
      longint active[STREAMS];
      bit settled[STREAMS];
      for (int s = 0; s < STREAMS; s++) begin
        status[s] = (holder[s] == null) ? 2 : quiet_status(holder[s]);
        active[s] = (holder[s] == null) ? -1 : holder[s].last_active;
        settled[s] = !stream_fresh(holder[s]);
      end
      oldest_sure = -1;
      oldest_all = -1;
      for (int s = 0; s < STREAMS; s++) begin
        if (!settled[s]) continue;
        if (oldest_all < 0 || active[s] < active[oldest_all]) oldest_all = s;
        if (status[s] == 2 && (oldest_sure < 0 || active[s] < active[oldest_sure])) oldest_sure = s;
      end
      if (oldest_sure >= 0) begin
        found.push_back(oldest_sure);
        for (int s = 0; s < STREAMS; s++) begin
          // Streams of one cycle order by number, the lower one older
          if (settled[s] && status[s] == 1 && (active[s] < active[oldest_sure] ||
              (active[s] == active[oldest_sure] && s < oldest_sure))) begin
            found.push_back(s);
          end
        end
      end else if (oldest_all >= 0) begin
        found.push_back(oldest_all);
        for (int s = 0; s < STREAMS; s++) begin
          if (settled[s] && status[s] == 1 && s != oldest_all) found.push_back(s);
        end
      end
      foreach (found[i]) begin
        bit known;
        if (!(found[i] inside {streams})) streams.push_back(found[i]);
        if (holder[found[i]] == null) begin
          no_holder = 1;
          continue;
        end
        known = 0;
        foreach (objects[j]) if (objects[j] == holder[found[i]]) known = 1;
        if (!known) objects.push_back(holder[found[i]]);
      end
    endfunction

    // Place each unbound occupant on one of its streams in turn, and collect the victims of
    // every placement, with the occupant each victim stream has in each
    function void place_unbound(int index, pb_stream_occ holder[STREAMS], ref int streams[$],
                                ref pb_stream_occ objects[$], ref bit no_holder);
      if (index == unbound.size()) begin
        victims_of(holder, streams, objects, no_holder);
        return;
      end
      foreach (unbound[index].candidates[i]) begin
        pb_stream_occ placed[STREAMS];
        int s;
        s = unbound[index].candidates[i];
        if (holder[s] != null && holder[s] != occ_by_stream[s]) continue;
        placed = holder;
        placed[s] = unbound[index];
        place_unbound(index + 1, placed, streams, objects, no_holder);
      end
    endfunction

    // Victim streams of a pointer this cycle, and the occupant replaced if it is known
    function void replace_candidates(ref int streams[$], output pb_stream_occ victim);
      pb_stream_occ holder[STREAMS];
      pb_stream_occ objects[$];
      bit no_holder;
      streams.delete();
      no_holder = 0;
      for (int s = 0; s < STREAMS; s++) holder[s] = occ_by_stream[s];
      if (pb_stream_report::trace) begin
        for (int s = 0; s < STREAMS; s++) begin
          if (holder[s] != null) begin
            pb_stream_report::note($sformatf("model: %s status %0d active %0d phase %s head%s",
                                             holder[s].name(), quiet_status(holder[s]),
                                             holder[s].last_active, holder[s].phase.name(),
                                             fifo_text(holder[s])));
          end
        end
      end
      place_unbound(0, holder, streams, objects, no_holder);
      victim = null;
      if (objects.size() == 1 && !no_holder) victim = objects[0];
    endfunction

    // The bench holds back a pointer that would end its stream at once while the model cannot
    // tell which stream it replaces, because no log read would name the stream
    function bit pointer_unsettled(pb_idx_ptr_t pointer);
      int streams[$];
      pb_stream_occ victim;
      int free_streams;
      int owner;
      note_quiet();
      foreach (unbound[i]) if (unbound[i].open_choice) return 1;
      free_streams = 0;
      for (int s = 0; s < STREAMS; s++) if (never_used[s]) free_streams++;
      if (free_streams > unbound.size()) return 0;
      replace_candidates(streams, victim);
      if (victim != null) return 0;
      owner = log.share_of(int'(pointer.line));
      return owner < 0 || !log.readable(owner, int'(pointer.line) - int'(log.shares[owner].base));
    endfunction

    // Least recently active quiet stream, else least recently active stream, or the streams it
    // could be
    function pb_stream_occ allocate_stream(pb_line_addr_t miss_addr, pb_idx_ptr_t pointer);
      pb_stream_occ occ;
      pb_stream_occ victim;
      int victim_streams[$];
      int free_streams[$];
      int line;
      int owner;

      note_quiet();
      occ_count++;
      occ = new(occ_count);
      occ.alloc_cycle = pb_stream_report::cycle;
      occ.last_active = pb_stream_report::cycle;
      occ.miss_addr = miss_addr;
      occ.first_line = int'(pointer.line);
      occ.slot = int'(pointer.slot);
      n_alloc_stream++;
      all_occs.push_back(occ);

      // Streams never used since reset come first, in an order the specification leaves open
      for (int s = 0; s < STREAMS; s++) if (never_used[s]) free_streams.push_back(s);
      if (free_streams.size() > unbound.size()) begin
        occ.candidates = free_streams;
      end else begin
        replace_candidates(victim_streams, victim);
        if (victim_streams.size() == 0) begin
          pb_stream_report::error("model: no stream to replace");
          return null;
        end
        // The first log read names the stream, and binding it retires the occupant it replaced
        if (victim == null) begin
          occ.candidates = victim_streams;
          occ.open_choice = 1;
        end
      end
      if (victim != null) begin
        retire_occ(victim);
        if (victim.stream >= 0) begin
          occ.candidates.push_back(victim.stream);
        end else begin
          victim.replaced_by = occ;
          dead_unbound.push_back(victim);
          occ.candidates = victim.candidates;
          foreach (unbound[i]) if (unbound[i] == victim) begin
            unbound.delete(i);
            break;
          end
        end
      end

      // Share and readability of the pointer's line
      line = int'(pointer.line);
      owner = log.share_of(line);
      occ.owner = owner;
      if (owner >= 0) begin
        occ.base = int'(log.shares[owner].base);
        occ.lines = int'(log.shares[owner].lines);
        occ.offset = line - occ.base;
      end
      pb_stream_report::note($sformatf("model: occupancy %0d for line %0d, streams%s, %s", occ.number,
                                       line, candidates_text(occ),
                                       (owner < 0 || !log.readable(owner, occ.offset)) ?
                                       "ends at once" : "reads it"));
      if (owner < 0 || !log.readable(owner, occ.offset)) begin
        occ.phase = OCC_ENDED;
        n_end_range++;

        // Which unused stream it took stays open until the others are seen. An occupant it may
        // have replaced is no longer held to going on.
        if (occ.candidates.size() > 1) begin
          for (int i = 0; i < occ.candidates.size(); i++) gen_known[occ.candidates[i]] = -1;
          if (victim_streams.size() > 1) begin
            foreach (victim_streams[i]) begin
              if (occ_by_stream[victim_streams[i]] != null) occ_by_stream[victim_streams[i]].uncertain = 1;
            end
            n_uncertain++;
          end
          occ.read_line = -1;
          unbound.push_back(occ);
        end else begin
          bind_stream(occ, occ.candidates[0]);
        end
        range_ended.push_back(occ);
        return occ;
      end
      occ.read_needed = 1;
      occ.read_line = line;
      occ.read_offset = occ.offset;
      if (occ.candidates.size() == 1) bind_stream(occ, occ.candidates[0]);
      else unbound.push_back(occ);
      return occ;
    endfunction

    function string candidates_text(pb_stream_occ occ);
      string text;
      text = "";
      foreach (occ.candidates[i]) text = {text, $sformatf(" %0d", occ.candidates[i])};
      return text;
    endfunction

    function void retire_occ(pb_stream_occ occ);
      // The engine takes a pointer some cycles late, and may be replaced before it decides
      if (occ.phase == OCC_ENDED && pb_stream_report::cycle - occ.range_cycle <= POINTER_SLACK) begin
        n_end_range--;
        n_range_possible++;
      end
      occ.phase = OCC_DEAD;
      occ.dead_cycle = pb_stream_report::cycle;
      n_skip_leftover += occ.fifo.size();
    endfunction

    function void bind_stream(pb_stream_occ occ, int s);
      if (occ_by_stream[s] != null && occ_by_stream[s] != occ) begin
        if (occ_by_stream[s].phase != OCC_DEAD) retire_occ(occ_by_stream[s]);
        previous[s] = occ_by_stream[s];
      end
      occ.stream = s;
      occ_by_stream[s] = occ;
      never_used[s] = 0;
      foreach (unbound[i]) begin
        foreach (unbound[i].candidates[j]) begin
          if (unbound[i].candidates[j] == s && unbound[i] != occ) begin
            unbound[i].candidates.delete(j);
            break;
          end
        end
      end
      if (gen_known[s] >= 0) occ.gen = (gen_known[s] + 1) % (1 << STREAM_GEN_W);
      gen_known[s] = occ.gen;

      // An unseen occupant left with one possible stream now has it
      foreach (unbound[i]) begin
        if (unbound[i].phase == OCC_ENDED && unbound[i].candidates.size() == 1) begin
          pb_stream_occ ghost;
          ghost = unbound[i];
          unbound.delete(i);
          bind_stream(ghost, ghost.candidates[0]);
          break;
        end
      end
    endfunction

    // Low channel: log reads and prefetches
    function void check_low(pb_stream_cycle_t c);
      pb_prefetch_id_t id;
      if (low_held && (!c.low_valid || c.low_req != low_last)) begin
        pb_stream_report::error("low channel request changed or dropped before i_low_ready");
      end
      if (c.low_valid && !low_held) low_valid_since = pb_stream_report::cycle;
      low_held = c.low_valid && !c.low_ready;
      low_last = c.low_req;
      if (!(c.low_valid && c.low_ready)) return;
      id = pb_prefetch_id_t'(c.low_req.id);
      if (c.low_req.core != pb_core_t'(core_id)) begin
        pb_stream_report::error($sformatf("low request with core %0d", c.low_req.core));
      end
      case (c.low_req.op)
        RQ_LOG_READ: log_read(c.low_req, id);
        RQ_PREFETCH: prefetch(c.low_req, id);
        default:
        pb_stream_report::error($sformatf("low request with op %s", c.low_req.op.name()));
      endcase
    endfunction

    function void log_read(pb_bank_req_t req, pb_prefetch_id_t id);
      pb_stream_occ occ;
      int s;
      s = int'(id.stream);
      n_log_read++;

      // A read outlives the replacement of its stream, and the generation repeats after four, so
      // a stream number has one read in flight and its owner takes the line
      if (read_busy[s]) begin
        pb_stream_report::error($sformatf(
                                "log read of line %0d by stream %0d while its earlier read is in flight",
                                req.log_line, s));
      end
      read_busy[s] = 1;
      read_owner[s] = null;
      if (id.entry != '0) begin
        pb_stream_report::error($sformatf("log read of line %0d with entry %0d in its id",
                                          req.log_line, id.entry));
      end

      // A log read never overtakes the write of its line, so a stream whose share lookup found
      // its line unreadable reads nothing. A later stream of the same line may read it.
      while (range_ended.size() > 0 && pb_stream_report::cycle - range_ended[0].alloc_cycle > POINTER_SLACK * 4) begin
        void'(range_ended.pop_front());
      end
      if (req.stream_start && !first_read_wanted(int'(req.log_line), s)) begin
        foreach (range_ended[i]) begin
          if (int'(req.log_line) == range_ended[i].first_line &&
              (range_ended[i].stream == s || (range_ended[i].stream < 0 && (s inside {range_ended[i].candidates})))) begin
            pb_stream_report::error($sformatf(
                "first log read of line %0d by stream %0d, which its share lookup found unreadable",
                req.log_line, s));
            return;
          end
        end
      end

      // Bind a new stream at its first read
      occ = null;
      foreach (unbound[i]) begin
        // A later read of a stream following its log can name the same line, so an open choice
        // takes only a first read, which a new generation and the start mark tell apart
        if (int'(req.log_line) == unbound[i].read_line && (s inside {unbound[i].candidates}) &&
            !(unbound[i].open_choice && (!req.stream_start ||
              (gen_known[s] >= 0 && int'(id.gen) != (gen_known[s] + 1) % (1 << STREAM_GEN_W))))) begin
          occ = unbound[i];
          unbound.delete(i);
          bind_stream(occ, s);
          break;
        end
      end
      // The first read of an occupant replaced before it was seen names its stream late
      if (occ == null) begin
        foreach (dead_unbound[i]) begin
          if (int'(req.log_line) == dead_unbound[i].read_line && (s inside {dead_unbound[i].candidates}) &&
              pb_stream_report::cycle - dead_unbound[i].dead_cycle <= POINTER_SLACK) begin
            pb_stream_occ victim;
            victim = dead_unbound[i];
            dead_unbound.delete(i);
            victim.gen = int'(id.gen);
            gen_known[s] = victim.gen;
            occ_by_stream[s] = victim;
            victim.stream = s;
            if (victim.replaced_by != null) begin
              foreach (unbound[j]) begin
                if (unbound[j] == victim.replaced_by) begin
                  unbound.delete(j);
                  break;
                end
              end
              victim.replaced_by.candidates.delete();
              victim.replaced_by.candidates.push_back(s);
              bind_stream(victim.replaced_by, s);
            end else begin
              never_used[s] = 0;
            end
            return;
          end
        end
      end
      if (occ == null) occ = occ_by_stream[s];
      if (occ == null) begin
        pb_stream_report::error($sformatf("log read of line %0d by stream %0d, which has no stream",
                                          req.log_line, s));
        return;
      end

      // The replaced occupant can still read for a few cycles after the pointer
      if (occ.gen != int'(id.gen) && previous[s] != null && previous[s].gen == int'(id.gen) &&
          pb_stream_report::cycle - previous[s].dead_cycle <= POINTER_SLACK) begin
        return;
      end
      if (occ.gen < 0) begin
        occ.gen = int'(id.gen);
        gen_known[s] = occ.gen;
      end

      // A read held on the channel across a replacement still goes out
      if (int'(id.gen) != occ.gen) begin
        if (occ.phase != OCC_DEAD && low_valid_since < occ.alloc_cycle) return;
        if (previous[s] != null && previous[s].gen == int'(id.gen) &&
            pb_stream_report::cycle - previous[s].dead_cycle <= POINTER_SLACK) begin
          return;
        end
        pb_stream_report::error($sformatf("log read of line %0d: gen %0d, %s expected", req.log_line,
                                          id.gen, occ.name()));
        return;
      end
      if (occ.phase inside {OCC_ENDED, OCC_DEAD}) begin
        pb_stream_report::error($sformatf("log read of line %0d by %s, which has ended",
                                          req.log_line, occ.name()));
        return;
      end
      if (occ.draining) begin
        pb_stream_report::error($sformatf("log read of line %0d by %s, which found it unreadable",
                                          req.log_line, occ.name()));
        return;
      end
      if (occ.read_outstanding) begin
        pb_stream_report::error($sformatf("%s: second log read (line %0d) before the first returned",
                                          occ.name(), req.log_line));
      end

      // Early reads are fine when the entries left are in the SVB already
      if (!occ.read_needed && occ.phase == OCC_RUN) plan_read(occ, 1);
      if (!occ.read_needed) begin
        pb_stream_report::error($sformatf("%s: log read of line %0d not expected", occ.name(),
                                          req.log_line));
        return;
      end
      if (int'(req.log_line) != occ.read_line) begin
        pb_stream_report::error($sformatf("%s: log read of line %0d, expected line %0d", occ.name(),
                                          req.log_line, occ.read_line));
      end
      // The first log read of a new stream carries the start mark, and no later one does
      if (req.stream_start != (occ.phase == OCC_CHECK)) begin
        pb_stream_report::error($sformatf("%s: log read of line %0d with stream_start %0b", occ.name(),
                                          req.log_line, req.stream_start));
      end
      if (req.stream_start) first_read(occ, req);
      occ.read_needed = 0;
      occ.read_outstanding = 1;
      read_owner[s] = occ;
    endfunction

    // A stream that waits for its first line may read it
    function bit first_read_wanted(int line, int s);
      if (occ_by_stream[s] != null && occ_by_stream[s].phase == OCC_CHECK &&
          occ_by_stream[s].read_needed && occ_by_stream[s].read_line == line) begin
        return 1;
      end
      foreach (unbound[i]) begin
        if (unbound[i].phase == OCC_CHECK && unbound[i].read_line == line &&
            (s inside {unbound[i].candidates})) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // The first log read leaves with the share lookup's verdict, a cycle after the pointer
    function void first_read(pb_stream_occ occ, pb_bank_req_t req);
      longint delay;
      n_start_read++;
      n_first_read++;
      delay = low_valid_since - occ.alloc_cycle;
      occ.first_read_cycle = low_valid_since;
      if (first_read_min < 0 || delay < first_read_min) first_read_min = delay;
      if (delay > first_read_max) first_read_max = delay;
      if (delay < SETUP_CYCLES) begin
        pb_stream_report::error($sformatf(
            "%s: first log read of line %0d %0d cycles after its pointer, before the share lookup's verdict",
            occ.name(), req.log_line, delay));
      end
    endfunction

    function string fifo_text(pb_stream_occ occ);
      string text;
      text = "";
      foreach (occ.fifo[i]) text = {text, $sformatf(" %h", occ.fifo[i].addr)};
      return text;
    endfunction

    // Next line of a running stream once four or fewer entries remain
    function void plan_read(pb_stream_occ occ, bit early = 0);
      int remaining;
      int unskipped;
      int next;
      if (occ.phase != OCC_RUN || occ.read_needed || occ.read_outstanding) return;
      if (occ.draining) begin
        end_drained(occ);
        return;
      end
      remaining = 0;
      unskipped = 0;
      foreach (occ.fifo[i]) begin
        if (!skippable(occ.fifo[i].addr, occ.fifo[i].push_cycle)) unskipped++;
        if (!early || !skippable(occ.fifo[i].addr, occ.fifo[i].push_cycle)) remaining++;
      end
      next = (occ.offset + 1) % occ.lines;
      if (remaining > BLOCKS_AHEAD + READ_SLACK && early) begin
        pb_stream_report::error($sformatf("%s: next log line read with %0d entries left to issue:%s",
                                          occ.name(), remaining, fifo_text(occ)));
      end else if (remaining > BLOCKS_AHEAD && !early) begin
        // The engine may count a few entries in its issue stages as gone already
        if (unskipped <= BLOCKS_AHEAD + READ_SLACK && !log.readable(occ.owner, next) &&
            !occ.range_possible) begin
          n_range_possible++;
          occ.range_possible = 1;
          pb_stream_report::note($sformatf("model: %s may end, next line unreadable", occ.name()));
        end
        return;
      end
      if (log.readable(occ.owner, next)) begin
        occ.read_needed = 1;
        occ.read_offset = next;
        occ.read_line = occ.base + next;
        occ.read_lap = (next == 0) ? !occ.expected_lap : occ.expected_lap;
      end else begin
        occ.draining = 1;
        pb_stream_report::note($sformatf("model: %s issues what it holds, next line unreadable:%s",
                                         occ.name(), fifo_text(occ)));
        end_drained(occ);
      end
    endfunction

    // A stream that found its next line unreadable ends once it holds no entry. Entries it may
    // have skipped leave the model's FIFO only at a later issue, so with those left it may end.
    function void end_drained(pb_stream_occ occ);
      int unskipped;
      unskipped = 0;
      foreach (occ.fifo[i]) if (!skippable(occ.fifo[i].addr, occ.fifo[i].push_cycle)) unskipped++;
      if (occ.fifo.size() == 0) begin
        if (occ.range_possible) n_range_possible--;
        occ.range_possible = 0;
        n_end_range++;
        occ.phase = OCC_ENDED;
        occ.range_cycle = pb_stream_report::cycle;
        pb_stream_report::note($sformatf("model: %s ends, next line unreadable", occ.name()));
      end else if (unskipped == 0 && !occ.range_possible) begin
        n_range_possible++;
        occ.range_possible = 1;
        pb_stream_report::note($sformatf("model: %s may end, only skipped entries left", occ.name()));
      end
    endfunction

    function void prefetch(pb_bank_req_t req, pb_prefetch_id_t id);
      int found;
      n_prefetch++;
      if (req.demand) pb_stream_report::error($sformatf("prefetch of %h with demand set", req.addr));
      found = -1;
      foreach (expected_prefetches[i]) begin
        if (expected_prefetches[i].entry == int'(id.entry)) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        pb_stream_report::error($sformatf("prefetch of %h for entry %0d without an allocation",
                                          req.addr, id.entry));
        return;
      end
      if (req.stream_start != expected_prefetches[found].start) begin
        pb_stream_report::error($sformatf(
            "prefetch of %h entry %0d: stream_start %0b, expected %0b", req.addr, id.entry,
            req.stream_start, expected_prefetches[found].start));
      end
      if (req.stream_start) n_start_prefetch++;
      if (req.svb_hit || req.victim_valid) begin
        pb_stream_report::error($sformatf("prefetch of %h with svb_hit %0b victim_valid %0b", req.addr,
                                          req.svb_hit, req.victim_valid));
      end
      if (expected_prefetches[found].addr != req.addr ||
          expected_prefetches[found].stream != int'(id.stream) ||
          expected_prefetches[found].gen != int'(id.gen)) begin
        pb_stream_report::error($sformatf(
            "prefetch of %h stream %0d gen %0d entry %0d, allocation was %h stream %0d gen %0d",
            req.addr, id.stream, id.gen, id.entry, expected_prefetches[found].addr,
            expected_prefetches[found].stream, expected_prefetches[found].gen));
      end
      expected_prefetches.delete(found);
    endfunction

    // An allocation is the issue of the stream's next entry
    function void issue(pb_stream_cycle_t c);
      pb_stream_occ occ;
      pb_expected_prefetch_t expected;
      int position;

      expected.stream = c.alloc_stream;
      expected.gen = c.alloc_gen;
      expected.entry = c.alloc_entry;
      expected.addr = c.alloc_addr;
      expected.cycle = pb_stream_report::cycle;
      expected.start = 0;
      expected_prefetches.push_back(expected);

      occ = occ_by_stream[c.alloc_stream];
      if (occ != null && occ.gen != c.alloc_gen && previous[c.alloc_stream] != null &&
          previous[c.alloc_stream].gen == c.alloc_gen &&
          pb_stream_report::cycle - previous[c.alloc_stream].dead_cycle <= POINTER_SLACK) begin
        occ = previous[c.alloc_stream];
        pb_stream_report::note($sformatf("%s issues after its replacement", occ.name()));
      end else if (occ == null || occ.gen != c.alloc_gen || occ.phase inside {OCC_DEAD, OCC_CHECK}) begin
        pb_stream_report::error($sformatf("allocation for line %h by stream %0d gen %0d, %s",
                                          c.alloc_addr, c.alloc_stream, c.alloc_gen,
                                          occ == null ? "no stream" : {occ.name(), " is not streaming"}));
        return;
      end
      if (!stream_enabled_long()) begin
        pb_stream_report::error($sformatf("%s issued %h while streaming is disabled", occ.name(),
                                          c.alloc_addr));
      end
      if (occ.paused) begin
        pb_stream_report::error($sformatf("%s issued %h while paused on entry %0d", occ.name(),
                                          c.alloc_addr, occ.paused_entry));
      end
      if (occ.ahead >= BLOCKS_AHEAD) begin
        pb_stream_report::error($sformatf("%s issued %h with %0d blocks ahead already", occ.name(),
                                          c.alloc_addr, occ.ahead));
      end

      // Entries before it must have been skipped
      position = -1;
      foreach (occ.fifo[i]) begin
        if (occ.fifo[i].addr == c.alloc_addr) begin
          position = i;
          break;
        end
      end
      if (position < 0) begin
        pb_stream_report::error($sformatf("%s issued %h, expected %s", occ.name(), c.alloc_addr,
                                          occ.fifo.size() > 0 ? $sformatf(
                                          "%h", occ.fifo[0].addr) : "nothing"));
        occ.ahead++;
        return;
      end
      for (int i = 0; i < position; i++) begin
        if (!skippable(occ.fifo[0].addr, occ.fifo[0].push_cycle)) begin
          pb_stream_report::error($sformatf("%s skipped %h, which was not in the SVB", occ.name(),
                                            occ.fifo[0].addr));
        end
        if (!occ.fifo[0].hit && !looked_up_since(occ.fifo[0].addr, occ.fifo[0].push_cycle)) begin
          pb_stream_report::error($sformatf(
              "%s issued %h past skipped line %h, whose hit bit is clear and which the core has not fetched",
              occ.name(), c.alloc_addr, occ.fifo[0].addr));
        end
        n_skip_inferred++;
        void'(occ.fifo.pop_front());
      end
      if (!occ.fifo[0].hit) begin
        occ.paused = 1;
        occ.paused_entry = c.alloc_entry;
      end

      // The first four prefetches of the entries of the first log line carry the start mark
      if (occ.fifo[0].first && occ.start_marks < pb_stream_pkg::START_PREFETCHES) begin
        occ.start_marks++;
        expected_prefetches[$].start = 1;
      end
      void'(occ.fifo.pop_front());
      occ.ahead++;
      occ.issued++;

      // Blocks of this occupant still live in the SVB, whatever the generation says
      entries[c.alloc_entry].occupancy = occ.number;
      begin
        int live = 0;
        for (int e = 0; e < SVB_BLOCKS; e++) begin
          if (entries[e].occupancy == occ.number &&
              entries[e].state inside {ENTRY_PENDING, ENTRY_VALID, ENTRY_CLAIMED}) begin
            live++;
          end
        end
        if (live > BLOCKS_AHEAD) begin
          pb_stream_report::error($sformatf("%s has %0d blocks live in the SVB after issuing %h",
                                            occ.name(), live, c.alloc_addr));
        end
      end
    endfunction

    // Two beats of a log line: check, then fill the stream's FIFO
    function void take_log_beat(pb_lane_beat_t beat);
      pb_prefetch_id_t id;
      pb_prefetch_id_t id0;
      pb_stream_occ occ;
      pb_stream_occ owner;
      pb_log_data_t line;
      bit bad;
      id = pb_prefetch_id_t'(beat.id);
      if (!beat.beat) begin
        log_beat0 = beat;
        log_beat0_valid = 1;
        return;
      end
      id0 = pb_prefetch_id_t'(log_beat0.id);
      if (!log_beat0_valid || id0 != id) begin
        pb_stream_report::error("bench: log data beat 1 without its beat 0");
        return;
      end
      log_beat0_valid = 0;
      line = {beat.data, log_beat0.data};
      bad = beat.log_bad || log_beat0.log_bad;
      if (bad) n_log_bad_any++;
      owner = read_owner[id.stream];
      if (!read_busy[id.stream]) begin
        pb_stream_report::error($sformatf("log line for stream %0d, which has no read in flight",
                                          id.stream));
      end
      read_busy[id.stream] = 0;
      read_owner[id.stream] = null;
      occ = occ_by_stream[id.stream];
      if (occ == null || occ != owner || occ.gen != int'(id.gen) || !occ.read_outstanding ||
          occ.phase inside {OCC_DEAD, OCC_ENDED}) begin
        return;
      end
      occ.read_outstanding = 0;

      // A stream that a new one may have replaced may have dropped its line, so a verdict that
      // ends it is left open, and the stream is no longer held to going on
      foreach (unbound[i]) begin
        if (unbound[i].open_choice && (occ.stream inside {unbound[i].candidates})) begin
          occ.uncertain = 1;
        end
      end
      if (occ.uncertain) n_line_open++;
      if (bad) n_log_bad_current++;
      if (occ.phase == OCC_CHECK) begin
        bit mismatch;
        mismatch = occ.slot >= LOG_ENTRIES_PER_LINE ||
            pb_log_model::entry_addr(line, occ.slot) != occ.miss_addr;
        if (bad && mismatch) begin
          n_end_either++;
          occ.phase = OCC_ENDED;
        end else if (bad) begin
          n_end_bad++;
          occ.phase = OCC_ENDED;
        end else if (mismatch) begin
          n_end_check++;
          pb_stream_report::note($sformatf("model: %s ends, check", occ.name()));
          occ.phase = OCC_ENDED;
        end else begin
          occ.phase = OCC_RUN;
          occ.expected_lap = pb_log_model::line_lap(line);
          for (int k = occ.slot + 1; k < LOG_ENTRIES_PER_LINE; k++) push_entry(occ, line, k, 1);
        end
        return;
      end
      occ.offset = occ.read_offset;
      if (bad) begin
        n_end_bad++;
        occ.phase = OCC_ENDED;
      end else if (pb_log_model::line_core(line) != occ.owner ||
                   pb_log_model::line_lap(line) != occ.read_lap) begin
        n_end_order++;
        pb_stream_report::note($sformatf("model: %s ends, order", occ.name()));
        occ.phase = OCC_ENDED;
      end else begin
        occ.expected_lap = occ.read_lap;
        for (int k = 0; k < LOG_ENTRIES_PER_LINE; k++) push_entry(occ, line, k);
      end
    endfunction

    // Older entries that may have been skipped are left out of the bound, because the model
    // learns of a skip only at the stream's next issue while the engine drops the entry at once
    function void push_entry(pb_stream_occ occ, pb_log_data_t line, int k, bit first = 0);
      pb_fifo_entry_t entry;
      int held;
      entry.addr = pb_log_model::entry_addr(line, k);
      entry.hit = pb_log_model::entry_hit(line, k);
      entry.first = first;
      entry.push_cycle = pb_stream_report::cycle;
      occ.fifo.push_back(entry);
      held = 0;
      foreach (occ.fifo[i]) begin
        if (occ.fifo[i].push_cycle == entry.push_cycle ||
            !skippable(occ.fifo[i].addr, occ.fifo[i].push_cycle)) begin
          held++;
        end
      end
      if (held > STREAM_FIFO_DEPTH + READ_SLACK) begin
        pb_stream_report::error($sformatf("%s: %0d entries held, past the FIFO depth", occ.name(),
                                          held));
      end
    endfunction

    // Event pulses of both units
    function void count_events(pb_stream_cycle_t c);
      pb_core_events_t svb_own;
      pb_core_events_t engine_own;
      svb_own = '0;
      svb_own.svb_hit = 1;
      svb_own.svb_claim_hit = 1;
      svb_own.block_consumed = 1;
      svb_own.block_discarded = 1;
      svb_own.block_invalidated = 1;
      svb_own.block_dropped = 1;
      engine_own = '0;
      engine_own.stream_alloc = 1;
      engine_own.stream_end_check = 1;
      engine_own.stream_end_bad = 1;
      engine_own.stream_end_order = 1;
      engine_own.stream_end_range = 1;
      engine_own.prefetch_issued = 1;
      engine_own.prefetch_skipped = 1;
      engine_own.log_read = 1;
      engine_own.log_bad = 1;
      if ((c.svb_events & ~svb_own) != '0) begin
        pb_stream_report::error($sformatf("SVB drives event fields it does not own: %h",
                                          c.svb_events & ~svb_own));
      end
      if ((c.engine_events & ~engine_own) != '0) begin
        pb_stream_report::error($sformatf("stream engine drives event fields it does not own: %h",
                                          c.engine_events & ~engine_own));
      end
      seen_svb_hit += c.svb_events.svb_hit;
      seen_svb_claim += c.svb_events.svb_claim_hit;
      seen_consumed += c.svb_events.block_consumed;
      seen_discarded += c.svb_events.block_discarded;
      seen_invalidated += c.svb_events.block_invalidated;
      seen_dropped += c.svb_events.block_dropped;
      seen_stream_alloc += c.engine_events.stream_alloc;
      seen_end_check += c.engine_events.stream_end_check;
      seen_end_bad += c.engine_events.stream_end_bad;
      seen_end_order += c.engine_events.stream_end_order;
      seen_end_range += c.engine_events.stream_end_range;
      seen_prefetch_issued += c.engine_events.prefetch_issued;
      seen_prefetch_skipped += c.engine_events.prefetch_skipped;
      seen_log_read += c.engine_events.log_read;
      seen_log_bad += c.engine_events.log_bad;
    endfunction

    function void compare_count(string name, int seen, int expected);
      if (seen > expected || seen < expected - reset_slack) begin
        pb_stream_report::error($sformatf("event %s: %0d pulses, expected %0d", name, seen, expected));
      end
    endfunction

    function void compare_range(string name, int seen, int low, int high);
      if (seen < low - reset_slack || seen > high) begin
        pb_stream_report::error($sformatf("event %s: %0d pulses, expected %0d to %0d", name, seen,
                                          low, high));
      end
    endfunction

    // Checks once the bench has drained
    function void final_check(bit stream_en);
      match_endings(1);
      foreach (retries[i]) begin
        pb_stream_report::error($sformatf("resend of fetch id %0d line %h never sent", retries[i].id,
                                          retries[i].addr));
      end
      foreach (reserved[i]) begin
        pb_stream_report::error($sformatf("line reserved in cycle %0d never sent",
                                          reserved[i].reserve_cycle));
      end
      foreach (expected_prefetches[i]) begin
        pb_stream_report::error($sformatf("prefetch of %h (entry %0d) allocated but never sent",
                                          expected_prefetches[i].addr, expected_prefetches[i].entry));
      end
      for (int e = 0; e < SVB_BLOCKS; e++) begin
        if (entries[e].state == ENTRY_CLAIMED && entries[e].data_done) begin
          pb_stream_report::error($sformatf("%s holds its data and was never delivered",
                                            entry_text(e)));
        end
      end

      // Streams that could still go on
      for (int s = 0; s < STREAMS; s++) begin
        pb_stream_occ occ;
        int left;
        occ = occ_by_stream[s];
        if (occ == null || !stream_en || occ.uncertain) continue;
        if (occ.phase == OCC_CHECK && !occ.read_outstanding) begin
          pb_stream_report::error($sformatf("%s never read its first log line %0d", occ.name(),
                                            occ.read_line));
        end
        if (occ.phase != OCC_RUN || occ.paused || skip_paused(occ)) continue;
        left = 0;
        foreach (occ.fifo[i]) if (!skippable(occ.fifo[i].addr, occ.fifo[i].push_cycle)) left++;
        if (occ.ahead < BLOCKS_AHEAD && left > 0) begin
          pb_stream_report::error($sformatf(
              "%s stopped with %0d blocks ahead and %0d entries left to issue, next %h", occ.name(),
              occ.ahead, left, occ.fifo[0].addr));
        end
        if (occ.read_needed) begin
          pb_stream_report::error($sformatf("%s never read log line %0d", occ.name(),
                                            occ.read_line));
        end
      end
      foreach (unbound[i]) begin
        if (unbound[i].phase == OCC_ENDED) continue;
        pb_stream_report::error($sformatf("stream for pointer line %0d never read it",
                                          unbound[i].read_line));
      end
    endfunction

    function void compare_events();
      int leftover_now;
      leftover_now = n_skip_leftover;
      for (int s = 0; s < STREAMS; s++) begin
        if (occ_by_stream[s] != null) leftover_now += occ_by_stream[s].fifo.size();
      end
      compare_count("svb_hit", seen_svb_hit, n_hit);
      compare_count("svb_claim_hit", seen_svb_claim, n_claim);
      compare_count("block_consumed", seen_consumed, n_end[END_CONSUMED]);
      compare_count("block_discarded", seen_discarded, n_end[END_DISCARDED]);
      compare_count("block_invalidated", seen_invalidated, n_end[END_INVALIDATED]);
      compare_count("block_dropped", seen_dropped, n_end[END_DROPPED]);
      compare_count("stream_alloc", seen_stream_alloc, n_alloc_stream);
      compare_range("stream_end_check", seen_end_check + seen_end_bad - n_end_bad,
                    n_end_check + n_end_either - n_line_open, n_end_check + n_end_either);
      compare_range("stream_end_bad", seen_end_bad, n_end_bad - n_line_open, n_end_bad + n_end_either);
      compare_range("stream_end_order", seen_end_order, n_end_order - n_line_open, n_end_order);
      compare_range("stream_end_range", seen_end_range, n_end_range, n_end_range + n_range_possible);
      compare_count("prefetch_issued", seen_prefetch_issued, n_prefetch);
      compare_range("prefetch_skipped", seen_prefetch_skipped, n_skip_inferred,
                    n_skip_inferred + leftover_now);
      compare_count("log_read", seen_log_read, n_log_read);
      compare_range("log_bad", seen_log_bad, n_log_bad_current - n_line_open, n_log_bad_any);
    endfunction

    function void summary();
      pb_stream_report::info($sformatf(
          "model: %0d hits, %0d claims (%0d delivered), %0d resends, %0d beats", n_hit, n_claim,
          n_delivered, n_retries, n_beats));
      pb_stream_report::info($sformatf(
          "model: endings consumed %0d discarded %0d invalidated %0d dropped %0d skipped %0d (%0d skips on the lane)",
          n_end[END_CONSUMED], n_end[END_DISCARDED], n_end[END_INVALIDATED], n_end[END_DROPPED],
          n_end[END_SKIPPED], n_bank_skip));
      pb_stream_report::info($sformatf(
          "model: %0d streams, %0d log reads, %0d prefetches, %0d skips seen, stream ends check %0d bad %0d order %0d range %0d, %0d aliased endings",
          n_alloc_stream, n_log_read, n_prefetch, seen_prefetch_skipped, n_end_check, n_end_bad,
          n_end_order, n_end_range, n_gen_alias));
      pb_stream_report::info($sformatf(
          "model: %0d stream starts marked on log reads, %0d on prefetches, %0d replacements and %0d log lines left open",
          n_start_read, n_start_prefetch, n_uncertain, n_line_open));
      if (n_first_read > 0) begin
        pb_stream_report::info($sformatf(
            "model: %0d first log reads, %0d to %0d cycles after their pointers", n_first_read,
            first_read_min, first_read_max));
      end
    endfunction
  endclass

  // Bank side of the low channel and the prefetch lane
  typedef enum int {
    ANSWER_DATA,
    ANSWER_DROP,
    ANSWER_LOG,
    ANSWER_ACK,
    ANSWER_SKIP
  } pb_answer_kind_e;

  typedef struct {
    longint ready;
    pb_answer_kind_e kind;
    logic [REQ_ID_W-1:0] id;
    pb_line_addr_t addr;
    int log_line;
    pb_log_data_t data;
    pb_line_poison_t poison;
    bit log_bad;
  } pb_answer_t;

  class pb_stream_bank;
    pb_log_model log;
    pb_answer_t answers[$];
    int ready_percent;
    int latency_min;
    int latency_max;
    int drop_percent;
    int skip_percent;
    int poison_percent;
    int gap_percent;
    int ack_percent;
    bit hold_all;
    bit hold_line[pb_line_addr_t];
    bit hold_log[int];
    bit drop_line[pb_line_addr_t];
    bit skip_line[pb_line_addr_t];
    pb_line_poison_t poison_line[pb_line_addr_t];
    bit sending;
    pb_answer_t current;
    int prefetches;
    int log_reads;

    function new(pb_log_model log);
      this.log = log;
      ready_percent = 100;
      latency_min = 3;
      latency_max = 10;
      drop_percent = 0;
      skip_percent = 0;
      poison_percent = 0;
      gap_percent = 0;
      ack_percent = 0;
      hold_all = 0;
      prefetches = 0;
      log_reads = 0;
      clear();
    endfunction

    function void clear();
      answers.delete();
      sending = 0;
    endfunction

    function bit low_ready();
      return $urandom_range(99) < ready_percent;
    endfunction

    static function pb_log_data_t random_line();
      pb_log_data_t line;
      for (int i = 0; i < LINE_W / 32; i++) line[32*i+:32] = $urandom();
      return line;
    endfunction

    // Schedule the answer to an accepted request
    function void accept(pb_bank_req_t req);
      pb_answer_t answer;
      answer.ready = pb_stream_report::cycle + $urandom_range(latency_max, latency_min);
      answer.id = req.id;
      answer.addr = req.addr;
      answer.log_line = int'(req.log_line);
      answer.log_bad = 0;
      answer.poison = '0;
      if (req.op == RQ_LOG_READ) begin
        log_reads++;
        answer.kind = ANSWER_LOG;
        answer.data = log.read_line(int'(req.log_line));
        answer.log_bad = log.bad.exists(int'(req.log_line)) || !log.image.exists(int'(req.log_line));
      end else begin
        prefetches++;
        answer.data = random_line();
        if (poison_line.exists(req.addr)) answer.poison = poison_line[req.addr];
        else if ($urandom_range(99) < poison_percent) answer.poison = pb_line_poison_t'($urandom());
        if (drop_line.exists(req.addr)) answer.kind = drop_line[req.addr] ? ANSWER_DROP : ANSWER_DATA;
        else answer.kind = ($urandom_range(99) < drop_percent) ? ANSWER_DROP : ANSWER_DATA;
        if (skip_line.exists(req.addr) ? skip_line[req.addr] : $urandom_range(99) < skip_percent) begin
          answer.kind = ANSWER_SKIP;
        end
      end
      answers.push_back(answer);
    endfunction

    // One prefetch-lane beat a cycle, the two beats of a line together
    function void next_beat(output bit valid, output pb_lane_beat_t beat);
      valid = 0;
      beat = '0;
      if (sending) begin
        sending = 0;
        valid = 1;
        beat = make_beat(current, 1);
        return;
      end
      if ($urandom_range(99) < gap_percent) return;
      foreach (answers[i]) begin
        if (answers[i].ready <= pb_stream_report::cycle &&
            !(answers[i].kind != ANSWER_LOG && (hold_all || hold_line.exists(answers[i].addr))) &&
            !(answers[i].kind == ANSWER_LOG && hold_log.exists(answers[i].log_line))) begin
          current = answers[i];
          answers.delete(i);
          valid = 1;
          beat = make_beat(current, 0);
          sending = current.kind inside {ANSWER_DATA, ANSWER_LOG};
          return;
        end
      end
      if ($urandom_range(99) < ack_percent) begin
        pb_answer_t ack;
        ack.kind = ANSWER_ACK;
        ack.id = REQ_ID_W'($urandom());
        ack.addr = '0;
        ack.log_line = 0;
        ack.data = '0;
        ack.poison = '0;
        ack.log_bad = 0;
        valid = 1;
        beat = make_beat(ack, 0);
      end
    endfunction

    function pb_lane_beat_t make_beat(pb_answer_t answer, bit number);
      pb_lane_beat_t beat;
      beat = '0;
      case (answer.kind)
        ANSWER_DATA: beat.kind = LB_PREFETCH_DATA;
        ANSWER_DROP: beat.kind = LB_PREFETCH_DROP;
        ANSWER_SKIP: beat.kind = LB_PREFETCH_SKIP;
        ANSWER_LOG: beat.kind = LB_LOG_DATA;
        default: beat.kind = LB_LOG_ACK;
      endcase
      beat.id = answer.id;
      beat.addr = answer.addr;
      beat.beat = number;
      beat.last = number || answer.kind inside {ANSWER_DROP, ANSWER_SKIP, ANSWER_ACK};
      beat.log_bad = answer.log_bad;
      beat.data = answer.data[BEAT_W*number+:BEAT_W];
      beat.poison = answer.poison[GRANULES_PER_BEAT*number+:GRANULES_PER_BEAT];
      return beat;
    endfunction

    // Line answered by the beat, for the kill rule of the bench
    function bit busy_line(pb_line_addr_t addr);
      return sending && current.addr == addr;
    endfunction

    function bit idle();
      return answers.size() == 0 && !sending;
    endfunction
  endclass

  // Core port side: lookups, kills, the ordered queue, deliveries and resends
  typedef struct {
    bit lookup;
    pb_line_addr_t addr;
    bit next_line;
    bit kill;
    pb_line_addr_t kill_addr;
    bit idle;
  } pb_port_command_t;

  class pb_stream_port;
    pb_stream_ref ref_model;
    pb_stream_bank bank;
    int lookup_percent;
    int kill_percent;
    int deliver_percent;
    int retry_percent;
    int valid_pick_percent;
    int pending_pick_percent;
    int stream_pick_percent;
    pb_line_addr_t other_lines[$];
    pb_port_command_t commands[$];
    bit id_busy[1 << FETCH_ID_W];
    bit queue_ready[$];
    bit queue_kill[$];
    int lookups;
    int kills;

    function new(pb_stream_ref ref_model, pb_stream_bank bank);
      this.ref_model = ref_model;
      this.bank = bank;
      lookup_percent = 0;
      kill_percent = 0;
      deliver_percent = 100;
      retry_percent = 100;
      valid_pick_percent = 40;
      pending_pick_percent = 25;
      stream_pick_percent = 20;
      lookups = 0;
      kills = 0;
      clear();
    endfunction

    function void clear();
      foreach (id_busy[i]) id_busy[i] = 0;
      queue_ready.delete();
      queue_kill.delete();
      commands.delete();
    endfunction

    function int room();
      return ISIDE_QUEUE_DEPTH - queue_ready.size();
    endfunction

    function int free_id();
      int start;
      start = $urandom_range((1 << FETCH_ID_W) - 1);
      for (int i = 0; i < (1 << FETCH_ID_W); i++) begin
        if (!id_busy[(start + i) % (1 << FETCH_ID_W)]) return (start + i) % (1 << FETCH_ID_W);
      end
      return -1;
    endfunction

    // A line worth fetching: in the SVB, about to be prefetched, or elsewhere
    function pb_line_addr_t pick_line();
      int roll;
      int choices[$];
      roll = $urandom_range(99);
      if (roll < valid_pick_percent + pending_pick_percent) begin
        for (int e = 0; e < SVB_BLOCKS; e++) begin
          if (roll < valid_pick_percent && ref_model.entries[e].state == ENTRY_VALID) choices.push_back(e);
          if (roll >= valid_pick_percent &&
              ref_model.entries[e].state inside {ENTRY_PENDING, ENTRY_CLAIMED, ENTRY_KILLED}) begin
            choices.push_back(e);
          end
        end
        if (choices.size() > 0) return ref_model.entries[choices[$urandom_range(choices.size() - 1)]].addr;
      end
      roll = $urandom_range(99);
      if (roll < stream_pick_percent * 100 / (100 - valid_pick_percent - pending_pick_percent + 1)) begin
        for (int s = 0; s < STREAMS; s++) begin
          if (ref_model.occ_by_stream[s] != null && ref_model.occ_by_stream[s].fifo.size() > 0) choices.push_back(s);
        end
        if (choices.size() > 0) begin
          pb_stream_occ occ;
          occ = ref_model.occ_by_stream[choices[$urandom_range(choices.size() - 1)]];
          return occ.fifo[$urandom_range(occ.fifo.size() > 2 ? 2 : occ.fifo.size() - 1)].addr;
        end
      end
      if (other_lines.size() > 0) return other_lines[$urandom_range(other_lines.size() - 1)];
      return pb_line_addr_t'({$urandom(), $urandom()});
    endfunction

    function pb_line_addr_t pick_kill_line();
      if ($urandom_range(99) < 70) begin
        int choices[$];
        for (int e = 0; e < SVB_BLOCKS; e++) begin
          if (ref_model.entries[e].state != ENTRY_INVALID) choices.push_back(e);
        end
        if (choices.size() > 0) return ref_model.entries[choices[$urandom_range(choices.size() - 1)]].addr;
      end
      return pick_line();
    endfunction

    // Kills that would leave the model two ways to read the cycle are left out
    function bit kill_allowed(pb_line_addr_t addr, bit pf_valid, pb_lane_beat_t pf_beat);
      int e;
      e = ref_model.find_entry(addr, 1);
      if (e < 0) return 1;
      if (pf_valid && pf_beat.kind inside {LB_PREFETCH_DATA, LB_PREFETCH_DROP, LB_PREFETCH_SKIP}) begin
        pb_prefetch_id_t id;
        id = pb_prefetch_id_t'(pf_beat.id);
        if (int'(id.entry) == e) return 0;
        for (int i = 0; i < SVB_BLOCKS; i++) begin
          if (ref_model.entries[i].addr == addr && int'(id.entry) == i) return 0;
        end
      end
      if (ref_model.entries[e].state == ENTRY_CLAIMED && ref_model.delivery_unresolved()) return 0;
      return 1;
    endfunction

    // Inputs for this cycle
    function void decide(bit pf_valid, pb_lane_beat_t pf_beat, output bit lookup_valid,
                         output int lookup_id, output pb_line_addr_t lookup_addr,
                         output bit lookup_next_line, output bit kill_valid,
                         output pb_line_addr_t kill_addr, output bit deliver_ready,
                         output bit retry_ready);
      pb_port_command_t command;
      bit have_command;
      int needed;
      lookup_valid = 0;
      lookup_id = 0;
      lookup_addr = '0;
      lookup_next_line = 0;
      kill_valid = 0;
      kill_addr = '0;
      have_command = 0;
      if (commands.size() > 0) begin
        command = commands[0];
        have_command = 1;
      end

      // Kill of an InvalidateI entering the queue
      if (have_command) begin
        kill_valid = command.kill;
        kill_addr = command.kill_addr;
      end else if ($urandom_range(99) < kill_percent && room() >= 1) begin
        kill_addr = pick_kill_line();
        kill_valid = kill_allowed(kill_addr, pf_valid, pf_beat);
      end

      // Lookup when the queue has room for the line
      needed = 2 + (kill_valid ? 1 : 0);
      lookup_id = free_id();
      if (have_command) begin
        if ((command.lookup && (room() < needed || lookup_id < 0)) ||
            (command.kill && !command.lookup && room() < 1)) begin
          kill_valid = 0;
        end else begin
          void'(commands.pop_front());
          lookup_valid = command.lookup;
          lookup_addr = command.addr;
          lookup_next_line = command.next_line;
        end
      end else if ($urandom_range(99) < lookup_percent && room() >= needed && lookup_id >= 0) begin
        lookup_valid = 1;
        lookup_addr = pick_line();
        lookup_next_line = $urandom_range(3) == 0;
      end
      deliver_ready = !lookup_valid && room() >= needed && $urandom_range(99) < deliver_percent;
      retry_ready = $urandom_range(99) < retry_percent;
    endfunction

    // Bookkeeping of the queue and the fetch ids after the cycle
    function void observe(pb_stream_cycle_t c);
      if (c.lookup_valid) begin
        lookups++;
        if (c.hit || c.claim) id_busy[c.lookup_id] = 1;
        if (c.hit) begin
          queue_ready.push_back(0);
          queue_ready.push_back(0);
          queue_kill.push_back(0);
          queue_kill.push_back(0);
        end
      end
      if (c.kill_valid) begin
        kills++;
        queue_ready.push_back(1);
        queue_kill.push_back(1);
      end
      if (c.deliver_valid && c.deliver_ready) begin
        queue_ready.push_back(0);
        queue_ready.push_back(0);
        queue_kill.push_back(0);
        queue_kill.push_back(0);
      end
      if (c.beat_valid) begin
        foreach (queue_ready[i]) begin
          if (!queue_ready[i] && !queue_kill[i]) begin
            queue_ready[i] = 1;
            break;
          end
        end
        if (c.beat.beat) id_busy[c.beat.id] = 0;
      end
      if (c.retry_valid && c.retry_ready) id_busy[c.retry.id] = 0;

      // The pins take one beat or InvalidateI a cycle
      if (queue_ready.size() > 0 && queue_ready[0]) begin
        void'(queue_ready.pop_front());
        void'(queue_kill.pop_front());
      end
    endfunction
  endclass

endpackage
