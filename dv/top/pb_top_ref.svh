// Transaction-level reference model of the cluster

class pb_top_ref;
  localparam int HISTORY_MAX = 32;

  typedef struct {
    longint start;
    pb_line_t value;
    string origin;
  } version_t;

  // Miss classes of "Temporal Instruction Fetch Streaming", section 4.2
  typedef enum {
    MISS_NON_REPETITIVE,
    MISS_NEW,
    MISS_HEAD,
    MISS_OPPORTUNITY
  } miss_class_e;

  pb_top_cfg cfg;
  pb_top_core cores[NUM_CORES];
  pb_top_fabric fabric;
  pb_top_stream_ref streams;

  // Memory image, one coherent value per line with its recent history
  version_t history[pb_line_addr_t][$];

  // Lines with a CboInval on its way, whose value falls back to memory
  int inval_pending[pb_line_addr_t];

  // Sets in which an uncorrectable error was injected
  bit damaged_set[int];

  // Lines reported in a retire report of a logging core
  bit logged[pb_line_addr_t];

  // Second snoop rule: the core whose L1-D or held WriteBack has the newest value of a line
  int dirty_core[pb_line_addr_t];

  // Cycles at which an L1-D was granted a line in E or M
  longint owner_grants[pb_line_addr_t][$];

  // Retired misses of each core with the hit bit
  pb_line_addr_t misses[NUM_CORES][$];
  bit miss_hit[NUM_CORES][$];

  int errors;
  int checks;

  function new(pb_top_cfg cfg);
    this.cfg = cfg;
    streams  = new(cfg, this);
  endfunction

  // Report a failed check
  function void fail(string text);
    errors++;
    $display("ERROR [ref] %s", text);
  endfunction

  function bit tolerates_poison(pb_line_addr_t addr);
    return damaged_set.exists(int'(pb_addr_set(addr)));
  endfunction

  // Coherent value of a line now
  function pb_line_t current(pb_line_addr_t addr);
    if (!history.exists(addr) || history[addr].size() == 0) begin
      return pb_top_initial_line(cfg.seed, addr);
    end
    return history[addr][$].value;
  endfunction

  // Start a new version of a line
  function void add_version(pb_line_addr_t addr, pb_line_t value, longint now, string origin);
    version_t version;
    if (!history.exists(addr) || history[addr].size() == 0) begin
      version.start  = 0;
      version.value  = pb_top_initial_line(cfg.seed, addr);
      version.origin = "initial";
      history[addr].push_back(version);
    end
    cfg.note(addr, now, $sformatf("new version by %s, granule 0 %016h", origin, value.data[63:0]));
    version.start  = now;
    version.value  = value;
    version.origin = origin;
    history[addr].push_back(version);
    if (history[addr].size() > HISTORY_MAX) void'(history[addr].pop_front());
  endfunction

  // Check a value that was current at some cycle between t0 and t1
  function void check_read(pb_line_addr_t addr, pb_line_t seen, longint t0, longint t1,
                           string what);
    bit tolerate;
    checks++;
    tolerate = tolerates_poison(addr);
    if (!history.exists(addr) || history[addr].size() == 0) begin
      if (!pb_top_line_matches(current(addr), seen, tolerate)) begin
        fail($sformatf(
             "%s of line %0h at cycle %0d: %s (initial value)",
             what,
             addr,
             t1,
             pb_top_line_diff(
                 current(addr), seen
             )
             ));
      end
      return;
    end
    for (int i = history[addr].size() - 1; i >= 0; i--) begin
      longint ends;
      ends = (i == history[addr].size() - 1) ? t1 : history[addr][i+1].start;
      if (ends < t0) break;
      if (history[addr][i].start <= t1 && pb_top_line_matches(
              history[addr][i].value, seen, tolerate
          )) begin
        return;
      end
    end
    fail($sformatf(
         "%s of line %0h in cycles %0d to %0d is not a value current then: %s (newest from %s at %0d)",
         what,
         addr,
         t0,
         t1,
         pb_top_line_diff(
             current(addr), seen
         ),
         history[addr][$].origin,
         history[addr][$].start
         ));
  endfunction

  // Check a copy that must hold the current value
  function void check_current(pb_line_addr_t addr, pb_line_t seen, longint now, string what);
    checks++;
    if (!pb_top_line_matches(current(addr), seen, tolerates_poison(addr))) begin
      fail($sformatf(
           "%s of line %0h at cycle %0d: %s", what, addr, now, pb_top_line_diff(current(addr), seen)
           ));
    end
  endfunction

  // A store by an owning core, made on its copy
  function void store(int core, pb_line_addr_t addr, pb_line_t copy, pb_line_t value, longint now);
    check_current(addr, copy, now, $sformatf("core %0d store on its copy", core));
    add_version(addr, value, now, $sformatf("store by core %0d", core));
    dirty_core[addr] = core;
  endfunction

  // Second snoop rule: the first snoop answer with data hands the newest value to the L2, and a
  // later answer without data, from a core whose WriteBack is still outstanding, changes nothing
  function void note_snoop_answer(int core, pb_line_addr_t addr, pb_snoop_kind_e kind, bit has_data,
                                  pb_line_t value, longint now);
    bit dirty;
    string what;
    dirty = dirty_core.exists(addr) && dirty_core[addr] == core;
    what  = $sformatf("core %0d answer to %s", core, kind.name());
    if (has_data) begin
      checks++;
      if (!dirty) begin
        fail($sformatf("%s of line %0h at cycle %0d carries data, but the core holds no modified value",
                       what, addr, now));
      end
      if (!inval_pending.exists(addr)) check_current(addr, value, now, what);
      dirty_core.delete(addr);
    end else if (dirty) begin
      fail($sformatf("%s of line %0h at cycle %0d has no data, but the core holds the newest value",
                     what, addr, now));
    end
  endfunction

  // Second snoop rule: an acknowledged WriteBack leaves no modified value in the core
  function void note_writeback_ack(int core, pb_line_addr_t addr, longint now);
    if (dirty_core.exists(addr) && dirty_core[addr] == core) dirty_core.delete(addr);
  endfunction

  // An L1-D took ownership of a line, which makes stream prefetches of it drop
  function void note_owner(pb_line_addr_t addr, longint now);
    owner_grants[addr].push_back(now);
    if (owner_grants[addr].size() > HISTORY_MAX) void'(owner_grants[addr].pop_front());
  endfunction

  // One L1-D owner at most, and no other copy beside it
  function void check_holders(pb_line_addr_t addr, longint now, string what);
    int owners;
    int sharers;
    int fetchers;
    string text;
    owners = 0;
    sharers = 0;
    fetchers = 0;
    text = "";
    for (int core = 0; core < NUM_CORES; core++) begin
      pb_top_mesi_e state;
      if (cores[core] == null) continue;
      state = cores[core].l1d_state_of(addr);
      if (state == MESI_E || state == MESI_M) owners++;
      if (state == MESI_S) sharers++;
      if (cores[core].l1i_holds(addr)) fetchers++;
      text = {
        text,
        $sformatf(" core %0d %s%s", core, state.name(), cores[core].l1i_holds(addr) ? "+I" : "")
      };
    end
    if (owners > 1 || (owners == 1 && (sharers > 0 || fetchers > 0))) begin
      fail($sformatf(
           "%s: line %0h has an owner beside other copies at cycle %0d:%s", what, addr, now, text));
    end
  endfunction

  // Retire reports and the miss sequence of each core
  function void note_retire(int core, pb_line_addr_t addr, bit svb_hit, longint now);
    misses[core].push_back(addr);
    miss_hit[core].push_back(svb_hit);
    if (cfg.log_en[core]) logged[addr] = 1'b1;
    streams.note_retire(core, addr, svb_hit, now);
  endfunction

  // A fetch answer, streamed or not, as the stream model sees it
  function void note_fetch(int core, pb_line_addr_t addr, bit next_line, bit streamed, longint t0,
                           longint t_first, bit fabric_read);
    if (streamed && !cfg.stream_en[core] && !streams.any_track(core)) begin
      fail($sformatf(
           "core %0d fetch of line %0h at cycle %0d is streamed with streaming off", core, addr, t_first
           ));
    end else if (streamed && !logged.exists(addr)) begin
      fail($sformatf(
           "core %0d fetch of line %0h at cycle %0d is streamed, but no log holds the line",
           core,
           addr,
           t_first
           ));
    end
    streams.on_fetch(core, addr, next_line, streamed, t0, t_first, fabric_read);
  endfunction

  // After a reset, modified data in the cluster is lost and memory holds the value
  function void reset_to_memory(longint now);
    foreach (history[addr]) begin
      pb_line_t value;
      value = fabric.memory_value(addr);
      if (value != history[addr][$].value) add_version(addr, value, now, "reset");
    end
    inval_pending.delete();
    dirty_core.delete();
    streams.reset(now);
  endfunction

  // Class every retired miss by its pairs with the misses around it
  function void classify(int core, output int counts[4], output int streamed[4]);
    int pair_total[string];
    int pair_seen[string];
    pb_line_addr_t seq[$];
    seq = misses[core];
    foreach (counts[i]) begin
      counts[i]   = 0;
      streamed[i] = 0;
    end
    for (int i = 1; i < seq.size(); i++) begin
      string key;
      key = $sformatf("%0h_%0h", seq[i-1], seq[i]);
      if (pair_total.exists(key)) pair_total[key]++;
      else pair_total[key] = 1;
    end
    for (int i = 0; i < seq.size(); i++) begin
      string pair_before;
      string pair_after;
      bit before_repeats;
      bit after_repeats;
      bit before_seen;
      bit after_seen;
      miss_class_e kind;
      pair_before = (i > 0) ? $sformatf("%0h_%0h", seq[i-1], seq[i]) : "";
      pair_after = (i + 1 < seq.size()) ? $sformatf("%0h_%0h", seq[i], seq[i+1]) : "";
      before_repeats = (i > 0) && pair_total[pair_before] > 1;
      after_repeats = (i + 1 < seq.size()) && pair_total[pair_after] > 1;
      before_seen = (i > 0) && pair_seen.exists(pair_before);
      after_seen = (i + 1 < seq.size()) && pair_seen.exists(pair_after);
      if (!before_repeats && !after_repeats) kind = MISS_NON_REPETITIVE;
      else if (before_seen) kind = MISS_OPPORTUNITY;
      else if (after_seen) kind = MISS_HEAD;
      else kind = MISS_NEW;
      counts[kind]++;
      if (miss_hit[core][i]) streamed[kind]++;
      if (i > 0) pair_seen[pair_before] = 1;
    end
  endfunction

  // Print the miss classes of every core
  function void report_misses();
    for (int core = 0; core < NUM_CORES; core++) begin
      int counts  [4];
      int streamed[4];
      if (misses[core].size() == 0) continue;
      classify(core, counts, streamed);
      $display(
          "[ref] core %0d misses %0d: non-repetitive %0d, new %0d, head %0d, opportunity %0d (%0d streamed)",
          core, misses[core].size(), counts[MISS_NON_REPETITIVE], counts[MISS_NEW],
          counts[MISS_HEAD], counts[MISS_OPPORTUNITY], streamed[MISS_OPPORTUNITY]);
    end
  endfunction

  // A flush or a Cbo flush or inval leaves no copy of the line in any L1
  function void check_gone(pb_line_addr_t addr, longint now, string what);
    checks++;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (cores[core] == null) continue;
      if (cores[core].l1d_state_of(addr) != MESI_I || cores[core].l1i_holds(addr)) begin
        fail($sformatf("%s: core %0d still holds line %0h at cycle %0d (L1-D %s%s)", what, core, addr,
                       now, cores[core].l1d_state_of(addr).name(),
                       cores[core].l1i_holds(addr) ? ", L1-I" : ""));
      end
    end
  endfunction

  // Memory holds the coherent value of a line the cluster has given up
  function void check_memory_current(pb_line_addr_t addr, longint now, string what);
    if (fabric == null) return;
    check_current(addr, fabric.memory_value(addr), now, what);
  endfunction

  // A CboClean leaves no L1-D owner, only shared copies
  function void check_no_owner(pb_line_addr_t addr, longint now, string what);
    checks++;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (cores[core] == null) continue;
      if (cores[core].l1d_state_of(addr) inside {MESI_E, MESI_M}) begin
        fail($sformatf("%s: core %0d still owns line %0h in %s at cycle %0d", what, core, addr,
                       cores[core].l1d_state_of(addr).name(), now));
      end
    end
  endfunction
endclass
