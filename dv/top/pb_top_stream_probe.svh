// Streamed blocks followed inside the L2, and discards by cause

class pb_top_stream_probe;
  // Cycles after a discard in which a fetch of the line means it left the SVB too early
  localparam longint REFETCH_WINDOW = 2000;
  // Blocks of a stream reported one by one, the rest together
  localparam int SERIALS = 8;
  // Ages of the core's last fetch of a line when a block of it arrived, in cycles
  localparam int AGES = 6;
  localparam longint AGE_LIMITS[AGES-1] = '{32, 64, 128, 512, 2048};
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_CHECK = 3'd1;
  localparam logic [2:0] STATE_PAUSED = 3'd3;
  localparam logic [2:0] STATE_WAITING = 3'd4;
  localparam logic [2:0] STATE_ENDED = 3'd5;
  // Cycles after a missed fetch in which a block of its line counts as late
  localparam longint LATE_WINDOW = 256;

  typedef enum {
    CAUSE_FETCHED,
    CAUSE_IN_FLIGHT,
    CAUSE_PAUSED,
    CAUSE_PAST_END,
    CAUSE_OTHER
  } cause_e;

  localparam int CAUSES = 5;

  typedef enum {
    LOST_LATE,
    LOST_DISCARDED,
    LOST_STARTING,
    LOST_PAUSED,
    LOST_ENDED,
    LOST_OTHER_LINES
  } lost_e;

  localparam int LOSSES = 6;

  typedef struct {
    longint at;
    logic [2:0] state;
  } state_change_t;

  typedef struct {
    pb_line_addr_t addr;
    int run;
    int serial;
    int entry;
    longint allocated;
    longint arrived;
    longint ended;
    int kind;
    bit held;
    bit in_flight;
  } block_t;

  // One stream from its pointer to its replacement
  typedef struct {
    int stream;
    int gen;
    pb_line_addr_t miss;
    longint pointer;
    longint first_alloc;
    longint first_arrival;
    int blocks;
    longint replaced;
    bit paused;
  } run_t;

  pb_top_env env;
  virtual pb_l2_stream_if vif;
  bit running;

  block_t blocks[NUM_CORES][$];
  run_t runs[NUM_CORES][$];
  int current[NUM_CORES][STREAMS];
  int entry_blocks[NUM_CORES][SVB_BLOCKS][$];
  logic [2:0] last_state[NUM_CORES][STREAMS];
  logic [STREAM_GEN_W-1:0] last_gen[NUM_CORES][STREAMS];
  state_change_t changes[NUM_CORES][STREAMS][$];
  longint pointer_time[NUM_CORES];
  pb_line_addr_t pointer_addr[NUM_CORES];

  // Results over all cores
  int causes[CAUSES];
  int discards;
  int serial_blocks[SERIALS+1];
  int serial_used[SERIALS+1];
  int ages[AGES];
  int ages_next_line[AGES];
  int fetched_in_stream;
  longint looked_up[NUM_CORES][pb_line_addr_t][$];
  int losses[LOSSES];
  int lost_total;

  function new(pb_top_env env);
    this.env = env;
    vif = env.stream_vif;
    foreach (current[core, stream]) current[core][stream] = -1;
  endfunction

  static function string cause_name(cause_e cause);
    case (cause)
      CAUSE_FETCHED: return "line already fetched by the core when the block arrived";
      CAUSE_IN_FLIGHT: return "core fetch of the line in flight when the block arrived";
      CAUSE_PAUSED: return "stream replaced while paused";
      CAUSE_PAST_END: return "stream ran past the end of the recurring sequence";
      default: return "other (line fetched again after the discard)";
    endcase
  endfunction

  static function string lost_name(lost_e lost);
    case (lost)
      LOST_LATE: return "stream reached the line after the fetch (block or skip)";
      LOST_DISCARDED: return "block of the line discarded before the fetch";
      LOST_STARTING: return "no block, a stream still in its start";
      LOST_PAUSED: return "no block, the core's other streams paused";
      LOST_ENDED: return "no block, every stream ended or idle";
      default: return "no block, streams following other lines";
    endcase
  endfunction

  // Follow the streams until stopped
  task run();
    if (vif == null) return;
    foreach (last_gen[core, stream]) begin
      last_gen[core][stream] = vif.stream_gen[core][stream];
      last_state[core][stream] = vif.stream_state[core][stream];
    end
    running = 1;
    while (running) begin
      @(posedge vif.i_clk);
      foreach (env.cores[core]) sample(core, env.cycle);
    end
  endtask

  function void stop();
    running = 0;
  endfunction

  function void sample(int core, longint now);
    // Take pointers from the prefetch lane ahead of those with the fetch data
    if (vif.stream_en[core] && vif.pf_valid[core] && vif.pf_beat[core].kind == LB_POINTER &&
        vif.pf_beat[core].idx_ptr.valid) begin
      pointer_time[core] = now;
      pointer_addr[core] = vif.pf_beat[core].addr;
    end else if (vif.ptr_valid[core] && vif.stream_en[core]) begin
      pointer_time[core] = now;
      pointer_addr[core] = vif.ptr_addr[core];
    end

    // A new generation is a new stream, and the old one was replaced in its last state
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (vif.stream_gen[core][stream] != last_gen[core][stream]) begin
        run_t fresh;
        if (current[core][stream] >= 0) begin
          runs[core][current[core][stream]].replaced = now;
          runs[core][current[core][stream]].paused = last_state[core][stream] == STATE_PAUSED;
        end
        fresh.stream = stream;
        fresh.gen = int'(vif.stream_gen[core][stream]);
        fresh.miss = pointer_addr[core];
        fresh.pointer = pointer_time[core];
        fresh.first_alloc = -1;
        fresh.first_arrival = -1;
        fresh.blocks = 0;
        fresh.replaced = -1;
        fresh.paused = 0;
        runs[core].push_back(fresh);
        current[core][stream] = runs[core].size() - 1;
      end
      if (vif.stream_state[core][stream] != last_state[core][stream]) begin
        state_change_t change;
        change.at = now;
        change.state = vif.stream_state[core][stream];
        changes[core][stream].push_back(change);
      end
      last_gen[core][stream] = vif.stream_gen[core][stream];
      last_state[core][stream] = vif.stream_state[core][stream];
    end

    // Entries the stream reached only after the core's lookup of their line
    if (vif.looked_up_skip[core]) looked_up[core][vif.looked_up_addr[core]].push_back(now);

    // Blocks given an SVB entry
    if (vif.alloc_fire[core]) begin
      block_t block;
      int run;
      run = current[core][vif.alloc_stream[core]];
      block.addr = vif.alloc_addr[core];
      block.run = run;
      block.entry = int'(vif.alloc_entry[core]);
      block.allocated = now;
      block.arrived = -1;
      block.ended = -1;
      block.kind = -1;
      block.serial = 0;
      if (run >= 0) begin
        runs[core][run].blocks++;
        block.serial = runs[core][run].blocks;
        if (runs[core][run].first_alloc < 0) runs[core][run].first_alloc = now;
      end
      blocks[core].push_back(block);
      entry_blocks[core][block.entry].push_back(blocks[core].size() - 1);
    end

    // Prefetch data arriving
    if (vif.pf_valid[core] && vif.pf_beat[core].kind == LB_PREFETCH_DATA && !vif.pf_beat[core].beat) begin
      pb_prefetch_id_t id;
      id = pb_prefetch_id_t'(vif.pf_beat[core].id);
      foreach (entry_blocks[core][id.entry][i]) begin
        int index;
        index = entry_blocks[core][id.entry][i];
        if (blocks[core][index].arrived >= 0) continue;
        blocks[core][index].arrived = now;
        blocks[core][index].held = env.cores[core].l1i_holds(blocks[core][index].addr);
        blocks[core][index].in_flight = env.cores[core].fetch_by_addr.exists(blocks[core][index].addr);
        if (blocks[core][index].run >= 0 && runs[core][blocks[core][index].run].first_arrival < 0)
          runs[core][blocks[core][index].run].first_arrival = now;
        break;
      end
    end

    // Endings, the oldest block of the entry first
    for (int kind = 0; kind < SVB_END_KINDS; kind++) begin
      pb_svb_end_t ending;
      ending = vif.block_end[core][kind];
      if (!ending.valid) continue;
      if (entry_blocks[core][ending.entry].size() == 0) continue;
      begin
        int index;
        index = entry_blocks[core][ending.entry].pop_front();
        blocks[core][index].ended = now;
        blocks[core][index].kind = kind;
      end
    end
  endfunction

  // Request times of each line the core fetched, and which of them were next-line fetches
  function void fetch_times(int core, ref longint times[pb_line_addr_t][$],
                            ref bit next_line[pb_line_addr_t][$]);
    times.delete();
    next_line.delete();
    foreach (env.cores[core].latencies[i]) begin
      times[env.cores[core].latencies[i].addr].push_back(env.cores[core].latencies[i].t0);
      next_line[env.cores[core].latencies[i].addr].push_back(env.cores[core].latencies[i].next_line);
    end
  endfunction

  // Bucket the age of the core's last fetch of a line already held when its block arrived
  function void note_age(ref longint times[pb_line_addr_t][$], ref bit next_line[pb_line_addr_t][$],
                         input int core, block_t block);
    int last;
    longint age;
    int bucket;
    last = -1;
    if (!times.exists(block.addr)) return;
    foreach (times[block.addr][i]) if (times[block.addr][i] <= block.arrived) last = i;
    if (last < 0) return;
    age = block.arrived - times[block.addr][last];
    bucket = AGES - 1;
    for (int b = AGES - 2; b >= 0; b--) if (age < AGE_LIMITS[b]) bucket = b;
    ages[bucket]++;
    ages_next_line[bucket] += next_line[block.addr][last];
    if (block.run >= 0 && times[block.addr][last] >= runs[core][block.run].pointer) fetched_in_stream++;
  endfunction

  function bit fetched_between(ref longint times[pb_line_addr_t][$], input pb_line_addr_t addr,
                               longint start_at, longint end_at);
    if (!times.exists(addr)) return 0;
    foreach (times[addr][i]) if (times[addr][i] >= start_at && times[addr][i] <= end_at) return 1;
    return 0;
  endfunction

  function cause_e cause_of(ref longint times[pb_line_addr_t][$], input int core, block_t block);
    if (block.in_flight) return CAUSE_IN_FLIGHT;
    if (block.held) return CAUSE_FETCHED;
    if (block.run >= 0 && runs[core][block.run].paused && runs[core][block.run].replaced >= 0
        && runs[core][block.run].replaced <= block.ended)
      return CAUSE_PAUSED;
    if (!fetched_between(times, block.addr, block.ended, block.ended + REFETCH_WINDOW)) return CAUSE_PAST_END;
    return CAUSE_OTHER;
  endfunction

  // State of a stream at a cycle, from its changes
  function logic [2:0] state_at(int core, int stream, longint at);
    int low;
    int high;
    low = 0;
    high = changes[core][stream].size();
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      if (changes[core][stream][middle].at <= at) low = middle + 1;
      else high = middle;
    end
    return low == 0 ? STATE_IDLE : changes[core][stream][low-1].state;
  endfunction

  // Class a missed fetch that the SVB did not serve by where its block was lost
  function lost_e lost_cause(int core, pb_line_addr_t addr, longint t0,
                             ref int line_blocks[pb_line_addr_t][$]);
    int starting;
    int paused;
    int quiet;
    if (line_blocks.exists(addr)) begin
      foreach (line_blocks[addr][i]) begin
        block_t block;
        block = blocks[core][line_blocks[addr][i]];
        if (block.allocated >= t0 && block.allocated <= t0 + LATE_WINDOW) return LOST_LATE;
      end
    end
    if (looked_up[core].exists(addr)) begin
      foreach (looked_up[core][addr][i]) begin
        if (looked_up[core][addr][i] >= t0 && looked_up[core][addr][i] <= t0 + LATE_WINDOW)
          return LOST_LATE;
      end
    end
    if (line_blocks.exists(addr)) begin
      foreach (line_blocks[addr][i]) begin
        block_t block;
        block = blocks[core][line_blocks[addr][i]];
        if (block.kind == int'(END_DISCARDED) && block.ended < t0 && block.ended + REFETCH_WINDOW >= t0)
          return LOST_DISCARDED;
      end
    end
    starting = 0;
    paused = 0;
    quiet = 0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      logic [2:0] state;
      state = state_at(core, stream, t0);
      starting += state == STATE_CHECK || state == STATE_WAITING;
      paused += state == STATE_PAUSED;
      quiet += state == STATE_ENDED || state == STATE_IDLE;
    end
    if (starting > 0) return LOST_STARTING;
    if (quiet == STREAMS) return LOST_ENDED;
    if (paused + quiet == STREAMS) return LOST_PAUSED;
    return LOST_OTHER_LINES;
  endfunction

  // Find where the opportunity misses that the SVB did not serve were lost. The retired misses
  // follow the order of the fetches that the trace waited on, so each is matched with the next
  // demand fetch of its line.
  function void report_losses(int core, ref int miss_class[$], input int opportunity);
    int line_blocks[pb_line_addr_t][$];
    int fetch_index;
    foreach (blocks[core][i]) line_blocks[blocks[core][i].addr].push_back(i);
    fetch_index = 0;
    foreach (env.ref_model.misses[core][m]) begin
      pb_line_addr_t addr;
      int found;
      addr = env.ref_model.misses[core][m];
      found = -1;
      for (int i = fetch_index; i < env.cores[core].latencies.size(); i++) begin
        if (!env.cores[core].latencies[i].next_line && env.cores[core].latencies[i].addr == addr) begin
          found = i;
          break;
        end
      end
      if (found < 0) continue;
      fetch_index = found + 1;
      if (m >= miss_class.size() || miss_class[m] != opportunity || env.ref_model.miss_hit[core][m])
        continue;
      losses[lost_cause(core, addr, env.cores[core].latencies[found].t0, line_blocks)]++;
      lost_total++;
    end
  endfunction

  // Print the losses over all cores against the opportunity misses
  function void print_losses(longint opportunity);
    $display("[probe] %0d opportunity misses not served, %0.1f %% of %0d:", lost_total,
             percent(longint'(lost_total), opportunity), opportunity);
    for (int l = 0; l < LOSSES; l++) begin
      $display("FIGURE lost_by_cause %0.1f %% of opportunity misses (%0d misses): %s",
               percent(longint'(losses[l]), opportunity), losses[l], lost_name(lost_e'(l)));
    end
  endfunction

  static function longint percentile(longint values[$], int share);
    if (values.size() == 0) return -1;
    values.sort();
    return values[(values.size() - 1) * share / 100];
  endfunction

  function real percent(longint part, longint whole);
    return whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  // Print the discards by cause, the use of a stream's first blocks and its start-up time
  function void report(longint misses);
    longint to_pointer[$];
    longint to_alloc[$];
    longint to_arrival[$];
    longint miss_gaps[$];
    foreach (causes[c]) causes[c] = 0;
    discards = 0;
    foreach (serial_blocks[s]) begin
      serial_blocks[s] = 0;
      serial_used[s] = 0;
    end
    foreach (ages[b]) begin
      ages[b] = 0;
      ages_next_line[b] = 0;
    end
    fetched_in_stream = 0;
    foreach (env.cores[core]) begin
      longint times[pb_line_addr_t][$];
      bit next_line[pb_line_addr_t][$];
      longint demand[pb_line_addr_t][$];
      longint last_miss;
      fetch_times(core, times, next_line);
      last_miss = -1;
      foreach (env.cores[core].latencies[i]) begin
        if (env.cores[core].latencies[i].next_line) continue;
        demand[env.cores[core].latencies[i].addr].push_back(env.cores[core].latencies[i].t0);
        if (last_miss >= 0) miss_gaps.push_back(env.cores[core].latencies[i].t0 - last_miss);
        last_miss = env.cores[core].latencies[i].t0;
      end
      foreach (blocks[core][i]) begin
        int serial;
        serial = blocks[core][i].serial > SERIALS ? 0 : blocks[core][i].serial;
        if (blocks[core][i].kind == int'(END_DROPPED) || blocks[core][i].serial == 0) continue;
        serial_blocks[serial]++;
        serial_used[serial] += blocks[core][i].kind == int'(END_CONSUMED);
        if (blocks[core][i].kind != int'(END_DISCARDED)) continue;
        discards++;
        causes[cause_of(times, core, blocks[core][i])]++;
        if (blocks[core][i].held) note_age(times, next_line, core, blocks[core][i]);
      end

      // Time from the demand miss that started a stream to its first block
      foreach (runs[core][r]) begin
        longint miss_t0;
        miss_t0 = -1;
        if (!demand.exists(runs[core][r].miss)) continue;
        foreach (demand[runs[core][r].miss][i]) begin
          if (demand[runs[core][r].miss][i] <= runs[core][r].pointer) miss_t0 = demand[runs[core][r].miss][i];
        end
        if (miss_t0 < 0) continue;
        to_pointer.push_back(runs[core][r].pointer - miss_t0);
        if (runs[core][r].first_alloc >= 0) to_alloc.push_back(runs[core][r].first_alloc - miss_t0);
        if (runs[core][r].first_arrival >= 0) to_arrival.push_back(runs[core][r].first_arrival - miss_t0);
      end
    end

    $display("[probe] %0d blocks discarded, %0.1f %% of %0d fetch misses:", discards,
             percent(longint'(discards), misses), misses);
    for (int c = 0; c < CAUSES; c++) begin
      $display("FIGURE discards_by_cause %0.1f %% of misses (%0d blocks, %0.1f %% of discards): %s",
               percent(longint'(causes[c]), misses), causes[c],
               percent(longint'(causes[c]), longint'(discards)),
               cause_name(cause_e'(c)));
    end
    for (int b = 0; b < AGES; b++) begin
      $display("[probe] held lines last fetched %s %0d cycles before the block arrived: %0d blocks, %0d of them by a next-line fetch",
               b == AGES - 1 ? "at least" : "under", b == AGES - 1 ? AGE_LIMITS[AGES-2] : AGE_LIMITS[b],
               ages[b], ages_next_line[b]);
    end
    $display("[probe] held lines fetched after their stream started: %0d blocks", fetched_in_stream);
    for (int s = 1; s <= SERIALS; s++) begin
      $display("[probe] block %0d of a stream: %0d issued, %0.1f %% used", s, serial_blocks[s],
               percent(longint'(serial_used[s]), longint'(serial_blocks[s])));
    end
    $display("[probe] block %0d and later of a stream: %0d issued, %0.1f %% used", SERIALS + 1,
             serial_blocks[0], percent(longint'(serial_used[0]), longint'(serial_blocks[0])));
    $display("FIGURE stream_start cycles from the demand miss (median, 90th percentile): pointer back %0d, %0d; first prefetch given an SVB entry %0d, %0d; first block at the SVB %0d, %0d; next demand miss %0d, %0d",
             percentile(to_pointer, 50), percentile(to_pointer, 90), percentile(to_alloc, 50),
             percentile(to_alloc, 90), percentile(to_arrival, 50), percentile(to_arrival, 90),
             percentile(miss_gaps, 50), percentile(miss_gaps, 90));
  endfunction
endclass
