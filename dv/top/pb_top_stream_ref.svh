// Stream side of the reference model

// Log of one core from one start of its writer
class pb_top_log_epoch;
  int core;
  int number;
  int base;
  int lines;
  bit active;
  pb_line_addr_t addr[$];
  bit hit[$];
  longint line_full[$];
  bit damaged[int];

  function new(int core, int number, int base, int lines, bit active);
    this.core = core;
    this.number = number;
    this.base = base;
    this.lines = lines;
    this.active = active;
  endfunction

  function int full_lines();
    return addr.size() / LOG_ENTRIES_PER_LINE;
  endfunction

  // Log line number that holds entry seq
  function int line_of(int seq);
    return base + (seq / LOG_ENTRIES_PER_LINE) % lines;
  endfunction

  function bit holds_line(int log_line);
    return lines > 0 && log_line >= base && log_line < base + lines;
  endfunction

  // Entry now held at a log line and slot, or -1 when none is written there
  function int seq_at(int log_line, int slot);
    int offset;
    int newest;
    int written;
    if (!holds_line(log_line) || slot >= LOG_ENTRIES_PER_LINE) return -1;
    offset = log_line - base;
    newest = full_lines() - 1;
    if (newest < offset) return -1;
    written = offset + ((newest - offset) / lines) * lines;
    return written * LOG_ENTRIES_PER_LINE + slot;
  endfunction

  // Written and not yet being packed again
  function bit readable(int seq);
    int written;
    if (!active || seq < 0) return 0;
    written = seq / LOG_ENTRIES_PER_LINE;
    if (written >= full_lines()) return 0;
    return addr.size() <= (written + lines) * LOG_ENTRIES_PER_LINE;
  endfunction

  // Readable by the window of the writer, which moves onto the next line of the share as soon as
  // the previous one is full. A line of the last lap stops being readable then, so a line of a
  // one-line share never is
  function bit surely_readable(int seq);
    int written;
    if (!readable(seq)) return 0;
    written = seq / LOG_ENTRIES_PER_LINE;
    return addr.size() < (written + lines) * LOG_ENTRIES_PER_LINE;
  endfunction

  // Cycle at which the line of entry seq was filled, or -1
  function longint full_time(int seq);
    int written;
    written = seq / LOG_ENTRIES_PER_LINE;
    return written < line_full.size() ? line_full[written] : -1;
  endfunction

  function void append(pb_line_addr_t line_addr, bit svb_hit, longint now);
    addr.push_back(line_addr);
    hit.push_back(svb_hit);
    if (addr.size() % LOG_ENTRIES_PER_LINE == 0) begin
      line_full.push_back(now);
      damaged.delete(line_of(addr.size() - 1));
    end
  endfunction
endclass

// One index pointer update sent by a log writer
typedef struct {
  int core;
  int log_line;
  int slot;
  longint sent;
} pb_top_index_update_t;

typedef class pb_top_stream_track;

// A block the model expects a stream to have placed in the SVB
class pb_top_stream_block;
  pb_line_addr_t addr;
  int seq;
  longint issued;
  longint last_use;
  bit strict;
  bit discarded;
  bit read_seen;
  longint filled;
  pb_top_stream_track track;

  function new(pb_line_addr_t addr, int seq, longint issued, bit strict, pb_top_stream_track track);
    this.addr = addr;
    this.seq = seq;
    this.issued = issued;
    this.last_use = issued;
    this.strict = strict;
    this.track = track;
    this.filled = -1;
  endfunction
endclass

// One stream the model follows, from one candidate pointer
class pb_top_stream_track;
  int core;
  int number;
  pb_line_addr_t miss_addr;
  pb_top_log_epoch epoch;
  int start_seq;
  int next_seq;
  longint started;
  bit strict;
  bit sole;
  bit replaced;
  bit finished;
  int ahead;
  int consumed;
  int issued;
  pb_top_stream_block paused_on;
  bit paused_on_line;
  bit waiting;
  int held_seq;
  bit held_withdrawn;
  pb_line_addr_t paused_line;
  longint need_time;
  int need_line;

  function new(int core, int number, pb_line_addr_t miss_addr, pb_top_log_epoch epoch, int seq,
               longint now, bit strict);
    this.core = core;
    this.number = number;
    this.miss_addr = miss_addr;
    this.epoch = epoch;
    this.start_seq = seq;
    this.next_seq = seq + 1;
    this.started = now;
    this.strict = strict;
    need_time = now;
    need_line = seq % LOG_ENTRIES_PER_LINE >= LOG_ENTRIES_PER_LINE - BLOCKS_AHEAD - 1
        ? seq / LOG_ENTRIES_PER_LINE + 1 : -1;
  endfunction

  // Entries the stream may have reached: those taken so far and a full allowance more
  function bit in_window(pb_line_addr_t addr, int slack, output int seq);
    int reach;
    reach = next_seq + BLOCKS_AHEAD + slack;
    for (int s = start_seq + 1; s < reach && s < epoch.addr.size(); s++) begin
      if (epoch.addr[s] == addr) begin
        seq = s;
        return 1;
      end
    end
    seq = -1;
    return 0;
  endfunction

  function string describe();
    return $sformatf(
        "stream %0d of core %0d (miss %0h at cycle %0d, log of core %0d entry %0d)",
        number,
        core,
        miss_addr,
        started,
        epoch.core,
        start_seq
    );
  endfunction
endclass

class pb_top_stream_ref;
  localparam int LOG_LINES_PER_WAY = NUM_BANKS * SETS_PER_BANK;
  // Cycles after which a retire report or a filled log line is taken as seen by the block
  localparam longint SETTLE = 64;
  // Cycles a prefetch may take from the model's issue to an SVB entry a fetch can find
  localparam longint PREFETCH_SETTLE = 40;
  // The same under load, where a log read or prefetch can wait behind a full low queue whose
  // every head ages before it joins the demand class and then issues once every five cycles
  localparam longint LOADED_SETTLE = longint'(LOW_QUEUE_DEPTH) * (longint'(AGING_LIMIT) + 6);
  localparam int WINDOW_SLACK = 8;
  // Cycles in which a block the model issued may still wait in the engine for its log line, the
  // SVB or the low channel, so that replacing its stream can withdraw it
  localparam longint WITHDRAW_SETTLE = 128;
  // Streams last active this close together may each be the one the engine replaces
  localparam longint ACTIVE_SETTLE = 32;
  localparam int UPDATES_KEPT = 8;
  localparam int TRACKS_KEPT = 2048;

  // A fetch that missed a block the model had predicted
  typedef struct {
    int core;
    pb_line_addr_t addr;
    longint issued;
    longint seen;
    bit sole;
    string what;
  } suspect_t;

  pb_top_cfg cfg;
  pb_top_ref ref_model;
  pb_top_fabric fabric;

  // Software view of the configuration
  int share_base[NUM_CORES];
  int share_lines[NUM_CORES];
  int log_ways;
  bit log_en[NUM_CORES];
  bit stream_en[NUM_CORES];
  bit mem_fill;

  // Cores whose writer may drop reports, so that their log holds only some of the reports and
  // its entries sit at other places than the model's
  bit lossy[NUM_CORES];

  // Logs, newest epoch last, and the index updates of every line
  pb_top_log_epoch epochs[NUM_CORES][$];
  int epoch_count;
  pb_top_index_update_t updates[pb_line_addr_t][$];

  // Streams of each core, with the four that the engine holds now
  pb_top_stream_track tracks[NUM_CORES][$];
  pb_top_stream_track slots[NUM_CORES][STREAMS][$];
  longint slot_active[NUM_CORES][STREAMS];
  int track_count;

  // Blocks the model takes as live in each SVB, and the streams that wait for an entry
  pb_top_stream_block blocks[NUM_CORES][$];
  pb_top_stream_track held[NUM_CORES][$];

  // InvalidateI snoops seen at the pins, per core and line
  longint invalidations[NUM_CORES][pb_line_addr_t][$];

  // Lines each core gave up as L1-I victims, and whether the banks may drop their notices
  longint victims[NUM_CORES][pb_line_addr_t][$];
  bit notices_lossy;

  // Skips the model predicted lately, with the stream and cycle of each
  pb_top_stream_track skip_track[NUM_CORES][pb_line_addr_t];
  longint skip_time[NUM_CORES][pb_line_addr_t];

  suspect_t suspects[$];
  int errors;
  int streams_started;
  int streams_strict;
  int blocks_predicted;
  int blocks_consumed;
  int blocks_late;
  int streamed_seen[NUM_CORES];
  int streamed_unexplained;
  int fabric_prefetches;
  int skips_predicted;
  int skips_open;
  int streams_held;
  int held_skipped;
  bit strict_checks;
  bit quiet_checks;
  longint issue_settle;
  longint withdraw_settle;
  longint active_settle;

  function new(pb_top_cfg cfg, pb_top_ref ref_model);
    this.cfg = cfg;
    this.ref_model = ref_model;
    strict_checks = 1;
    issue_settle = PREFETCH_SETTLE;
    withdraw_settle = WITHDRAW_SETTLE;
    active_settle = ACTIVE_SETTLE;
    reset(0);
  endfunction

  function void fail(string text);
    errors++;
    ref_model.errors++;
    $display("ERROR [stream ref] %s", text);
  endfunction

  // A reset clears the streams, the SVBs, the pointers and the configuration
  function void reset(longint now);
    for (int core = 0; core < NUM_CORES; core++) begin
      share_base[core] = 0;
      share_lines[core] = 0;
      log_en[core] = 0;
      stream_en[core] = 0;
      lossy[core] = 0;
      epochs[core].delete();
      tracks[core].delete();
      blocks[core].delete();
      held[core].delete();
      invalidations[core].delete();
      victims[core].delete();
      skip_track[core].delete();
      skip_time[core].delete();
      for (int slot = 0; slot < STREAMS; slot++) begin
        slots[core][slot].delete();
        slot_active[core][slot] = 0;
      end
    end
    log_ways = 0;
    mem_fill = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      cfg.log_en[core] = 0;
      cfg.stream_en[core] = 0;
    end
    updates.delete();
    for (int core = 0; core < NUM_CORES; core++) restart_log(core);
  endfunction

  // Configuration as software writes it
  function bit share_fits(int core);
    return share_lines[core] > 0 && share_base[core] + share_lines[core] <= log_ways * LOG_LINES_PER_WAY;
  endfunction

  function pb_top_log_epoch current_epoch(int core);
    return epochs[core][$];
  endfunction

  // The writer starts again at the share's first line with lap bit 0
  function void restart_log(int core);
    pb_top_log_epoch epoch;
    epoch = new(core, epoch_count++, share_base[core], share_lines[core], log_en[core] && share_fits(core));
    epochs[core].push_back(epoch);
    if (epochs[core].size() > 4) void'(epochs[core].pop_front());
  endfunction

  function void set_share(int core, int base, int lines);
    if (base == share_base[core] && lines == share_lines[core]) return;
    share_base[core]  = base;
    share_lines[core] = lines;
    restart_log(core);
  endfunction

  function void set_log_en(int core, bit enable);
    log_en[core] = enable;
    refresh_activity(core);
  endfunction

  // A share so small, or acknowledgments so slow, that the writer may drop reports
  function void set_lossy(int core, bit value);
    lossy[core] = value;
    if (value) begin
      foreach (tracks[core][i]) tracks[core][i].strict = 0;
    end
  endfunction

  function void set_log_ways(int ways);
    log_ways = ways;
    for (int core = 0; core < NUM_CORES; core++) refresh_activity(core);
  endfunction

  // Streaming off holds the core's streams, whose log reads and SVB requests wait until it is on
  // again, so their timing is no longer known
  function void set_stream_en(int core, bit enable, longint now);
    bit was_enabled;
    was_enabled = stream_en[core];
    stream_en[core] = enable;
    if (!enable) begin
      foreach (tracks[core][i]) tracks[core][i].strict = 0;
    end else if (!was_enabled) begin
      foreach (tracks[core][i]) advance(tracks[core][i], now);
    end
  endfunction

  // Logging stopped and started again begins a new epoch, since the window restarts or resumes
  function void refresh_activity(int core);
    bit active;
    active = log_en[core] && share_fits(core);
    if (active == current_epoch(core).active) return;
    if (!active) begin
      current_epoch(core).active = 0;
      foreach (tracks[core][i]) if (tracks[core][i].epoch == current_epoch(core)) tracks[core][i].strict = 0;
    end else begin
      restart_log(core);
    end
  endfunction

  // A retire report as the core sends it
  function void note_retire(int core, pb_line_addr_t addr, bit svb_hit, longint now);
    pb_top_log_epoch epoch;
    pb_top_index_update_t update;
    int seq;
    epoch = current_epoch(core);
    if (!epoch.active) return;
    seq = epoch.addr.size();
    epoch.append(addr, svb_hit, now);
    update.core = core;
    update.log_line = epoch.line_of(seq);
    update.slot = seq % LOG_ENTRIES_PER_LINE;
    update.sent = now;
    updates[addr].push_back(update);
    if (updates[addr].size() > UPDATES_KEPT) void'(updates[addr].pop_front());
  endfunction

  // Log line that holds the newest entry of a line in a core's log, for error injection
  function int newest_log_line(int core, pb_line_addr_t addr);
    pb_top_log_epoch epoch;
    epoch = current_epoch(core);
    for (int seq = epoch.full_lines() * LOG_ENTRIES_PER_LINE - 1; seq >= 0; seq--) begin
      if (epoch.addr[seq] == addr && epoch.readable(seq)) return epoch.line_of(seq);
    end
    return -1;
  endfunction

  // A double-bit error placed in a log line, until the writer rewrites it
  function void damage(int log_line);
    for (int core = 0; core < NUM_CORES; core++) begin
      foreach (epochs[core][e]) if (epochs[core][e].holds_line(log_line)) epochs[core][e].damaged[log_line] = 1;
    end
  endfunction

  // Epochs whose share holds a log line: the lowest core's current one first, older ones after
  function void owners(int log_line, ref pb_top_log_epoch found[$], ref bit strict[$]);
    found.delete();
    strict.delete();
    for (int core = 0; core < NUM_CORES; core++) begin
      if (current_epoch(core).holds_line(log_line) && share_fits(core)) begin
        found.push_back(current_epoch(core));
        strict.push_back(1);
        break;
      end
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      foreach (epochs[core][e]) begin
        if (epochs[core][e] == current_epoch(core) || !epochs[core][e].holds_line(log_line)) continue;
        found.push_back(epochs[core][e]);
        strict.push_back(0);
      end
    end
  endfunction

  // A fetch answered at the pins
  function void on_fetch(int core, pb_line_addr_t addr, bit next_line, bit streamed, longint t0,
                         longint t_first, bit fabric_read);
    foreach (held[core][i]) begin
      if (held[core][i].epoch.addr[held[core][i].held_seq] == addr) held[core][i].held_withdrawn = 1;
    end
    if (streamed) on_streamed(core, addr, t_first);
    else on_unstreamed(core, addr, t0, t_first);
    resume_skipped(core, addr, t_first);
    if (!streamed && !next_line && !fabric_read && stream_en[core]) start_stream(core, addr, t0, t_first);
  endfunction

  // A streamed answer ends a block as consumed, or must fall in the window of a stream
  function void on_streamed(int core, pb_line_addr_t addr, longint now);
    pb_top_stream_block block;
    streamed_seen[core]++;
    if (!stream_en[core] && !any_track(core)) begin
      fail($sformatf("core %0d fetch of line %0h at cycle %0d is streamed with no stream ever started",
                     core, addr, now));
      return;
    end
    block = find_block(core, addr);
    if (block != null) begin
      end_block(block, now, "consumed");
      blocks_consumed++;
      return;
    end
    if (resume_paused(core, addr, now)) return;
    if (!explained(core, addr, 1) && !in_lossy_log(addr)) begin
      streamed_unexplained++;
      fail($sformatf(
           "core %0d fetch of line %0h at cycle %0d is streamed, but no stream of the core could have prefetched it",
           core, addr, now));
    end
  endfunction

  // The model keeps the blocks of every candidate stream, so it may discard a block that the SVB
  // still holds. A stream paused on such a block resumes when the core is served it streamed
  function bit resume_paused(int core, pb_line_addr_t addr, longint now);
    bit found;
    found = 0;
    foreach (tracks[core][i]) begin
      pb_top_stream_track track;
      track = tracks[core][i];
      if (track.replaced || track.paused_on == null || !track.paused_on.discarded
          || track.paused_on.addr != addr) continue;
      track.paused_on = null;
      track.consumed++;
      touch_slot(track, now);
      advance(track, now);
      found = 1;
    end
    return found;
  endfunction

  // A stream paused on a skipped line resumes once the core fetches that line
  function void resume_skipped(int core, pb_line_addr_t addr, longint now);
    foreach (tracks[core][i]) begin
      pb_top_stream_track track;
      track = tracks[core][i];
      if (track.replaced || !track.paused_on_line || track.paused_line != addr) continue;
      track.paused_on_line = 0;
      advance(track, now);
    end
  endfunction

  function bit any_track(int core);
    return tracks[core].size() > 0;
  endfunction

  // The line lies in the window of some stream of the core. A streamed answer that the window
  // explains counts as consumed on that stream, which the engine may have followed further
  function bit explained(int core, pb_line_addr_t addr, bit credit = 0);
    int seq;
    foreach (tracks[core][i]) begin
      if (tracks[core][i].in_window(addr, WINDOW_SLACK + tracks[core][i].consumed, seq)) begin
        if (credit) tracks[core][i].consumed++;
        return 1;
      end
    end
    return 0;
  endfunction

  // A log that lost reports may send a stream anywhere along it, so a line it holds explains a
  // streamed answer
  function bit in_lossy_log(pb_line_addr_t addr);
    for (int core = 0; core < NUM_CORES; core++) begin
      if (!lossy[core]) continue;
      foreach (epochs[core][e]) begin
        pb_top_log_epoch epoch;
        epoch = epochs[core][e];
        foreach (epoch.addr[i]) if (epoch.addr[i] == addr) return 1;
      end
    end
    return 0;
  endfunction

  // An answer without streamed for a block the model holds
  function void on_unstreamed(int core, pb_line_addr_t addr, longint t0, longint now);
    pb_top_stream_block block;
    block = find_block(core, addr);
    if (block == null) return;
    if (block.issued + issue_settle > t0) begin
      // The fetch ran ahead of the prefetch, so the engine skips the line it finds among the
      // core's recent fetches. A block it had already issued then waits in the SVB.
      blocks_late++;
      end_block(block, now, "skipped");
      return;
    end
    if (block.strict && block.track.strict && strict_checks) begin
      suspect_t suspect;
      suspect.core = core;
      suspect.addr = addr;
      suspect.issued = block.issued;
      suspect.seen = now;
      suspect.sole = block.track.sole;
      suspect.what = block.track.describe();
      suspects.push_back(suspect);
    end
    end_block(block, now, "missed");
  endfunction

  function pb_top_stream_block find_block(int core, pb_line_addr_t addr);
    foreach (blocks[core][i]) if (blocks[core][i].addr == addr) return blocks[core][i];
    return null;
  endfunction

  // A block leaves the SVB; its stream may issue again
  function void end_block(pb_top_stream_block block, longint now, string how, bit go_on = 1);
    pb_top_stream_track track;
    int core;
    track = block.track;
    core = track.core;
    foreach (blocks[core][i]) begin
      if (blocks[core][i] == block) begin
        blocks[core].delete(i);
        break;
      end
    end
    cfg.note(block.addr, now, $sformatf("stream model: block of core %0d %s", core, how));
    if (track.replaced) return;
    track.ahead--;
    if (how == "consumed") begin
      track.consumed++;
      touch_slot(track, now);
    end
    if (how inside {"consumed", "skipped"} && track.paused_on == block) track.paused_on = null;
    if (go_on) advance(track, now);
  endfunction

  // An L1-I victim sent in a fetch request
  function void on_victim(int core, pb_line_addr_t addr, longint now);
    // A line given up before the skip the model predicted reached the tags may be prefetched
    if (skip_time[core].exists(addr) && skip_time[core][addr] + issue_settle > now) skip_track[core][addr].strict = 0;
    victims[core][addr].push_back(now);
    if (victims[core][addr].size() > UPDATES_KEPT) void'(victims[core][addr].pop_front());
  endfunction

  // An InvalidateI kills the core's SVB entry of the line
  function void on_invalidate(int core, pb_line_addr_t addr, longint now);
    pb_top_stream_block block;
    invalidations[core][addr].push_back(now);
    block = find_block(core, addr);
    if (block != null) end_block(block, now, "invalidated");
  endfunction

  // A fabric read made for a prefetch must be a line some stream could issue
  function void on_fabric_prefetch(pb_line_addr_t addr, longint now);
    fabric_prefetches++;
    if (!mem_fill) begin
      fail($sformatf("fabric read of line %0h at cycle %0d has prefetch set with memory fills off", addr, now));
      return;
    end
    for (int core = 0; core < NUM_CORES; core++) if (explained(core, addr)) return;
    fail($sformatf("fabric prefetch read of line %0h at cycle %0d, which no stream could issue", addr, now));
  endfunction

  // The newest pointer the tag of a line can hold, and the older ones a dropped or delayed update
  // leaves. The newest is settled when it was sent long enough before the fetch, since index
  // updates wait behind all other work in the bank
  function void candidates(pb_line_addr_t addr, longint t0, ref pb_top_index_update_t found[$],
                           output bit settled);
    longint filled;
    longint settle;
    settle = issue_settle > SETTLE ? issue_settle : SETTLE;
    found.delete();
    settled = 1;
    if (!updates.exists(addr)) return;
    filled = -1;
    if (fabric.read_times.exists(addr)) begin
      foreach (fabric.read_times[addr][i]) if (fabric.read_times[addr][i] < t0) filled = fabric.read_times[addr][i];
    end
    foreach (updates[addr][i]) begin
      if (updates[addr][i].sent < filled || updates[addr][i].sent > t0) continue;
      found.push_front(updates[addr][i]);
    end
    if (found.size() > 0 && found[0].sent + settle > t0) settled = 0;
    if (filled >= 0 && filled + SETTLE > t0) settled = 0;
  endfunction

  // A demand fetch that missed the SVB and hit the L2 starts a stream from its pointer
  function void start_stream(int core, pb_line_addr_t addr, longint t0, longint now);
    pb_top_index_update_t found[$];
    bit settled;
    bit newest_sure;
    int slot;
    candidates(addr, t0, found, settled);
    if (found.size() == 0) return;

    // Updates sent close together may reach the tag in either order
    newest_sure = found.size() == 1
        || found[1].sent + (issue_settle > SETTLE ? issue_settle : SETTLE) <= found[0].sent;

    // The engine replaces a paused or ended stream before one still streaming, the least recently
    // active first, and the replacement withdraws what the stream still holds
    slot = -1;
    for (int s = 0; s < STREAMS; s++) begin
      if (!slot_idle(core, s)) continue;
      if (slot < 0 || slot_active[core][s] < slot_active[core][slot]) slot = s;
    end
    if (slot < 0) begin
      slot = 0;
      for (int s = 1; s < STREAMS; s++) if (slot_active[core][s] < slot_active[core][slot]) slot = s;
    end
    foreach (slots[core][slot][i]) begin
      slots[core][slot][i].replaced = 1;
      withdraw(slots[core][slot][i], now);
    end

    // A stream last active at about the same time, or one that the model takes as paused or ended
    // while the engine may not yet, may be the engine's choice instead
    for (int s = 0; s < STREAMS; s++) begin
      if (s == slot) continue;
      if (slot_active[core][s] > slot_active[core][slot] + active_settle
          && slot_idle(core, s) == slot_idle(core, slot)) continue;
      foreach (slots[core][s][i]) begin
        slots[core][s][i].strict = 0;
        withdraw(slots[core][s][i], now);
      end
    end
    slots[core][slot].delete();
    slot_active[core][slot] = now;
    if (!settled) begin
      // A pointer still on its way leaves the engine's choice of stream open
      foreach (tracks[core][i]) tracks[core][i].strict = 0;
    end

    foreach (found[c]) begin
      pb_top_log_epoch owner_epochs[$];
      bit owner_strict[$];
      owners(found[c].log_line, owner_epochs, owner_strict);
      foreach (owner_epochs[e]) begin
        pb_top_stream_track track;
        int seq;
        bit strict;
        seq = owner_epochs[e].seq_at(found[c].log_line, found[c].slot);
        if (!owner_epochs[e].readable(seq) || owner_epochs[e].addr[seq] != addr) continue;
        if (owner_epochs[e].damaged.exists(found[c].log_line)) continue;
        strict = settled && newest_sure && c == 0 && owner_strict[e]
            && owner_epochs[e].full_time(seq) + SETTLE <= t0
            && owner_epochs[e].surely_readable(seq) && !lossy[owner_epochs[e].core];
        track = new(core, track_count++, addr, owner_epochs[e], seq, now, strict);
        track.sole = found.size() == 1 && owner_epochs.size() == 1;
        tracks[core].push_back(track);
        if (tracks[core].size() > TRACKS_KEPT) void'(tracks[core].pop_front());
        slots[core][slot].push_back(track);
        streams_started++;
        streams_strict += strict;
        cfg.note(addr, now, $sformatf("stream model: %s%s", track.describe(), strict ? ", strict" : ""));
        if (track.need_line >= 0) check_need(track, now);
        advance(track, now);
      end
    end
  endfunction

  // Every stream the model follows in a slot is paused or has ended
  function bit slot_idle(int core, int slot);
    foreach (slots[core][slot][i]) begin
      pb_top_stream_track track;
      track = slots[core][slot][i];
      if (!track.finished && track.paused_on == null && !track.paused_on_line && stream_en[core])
        return 0;
    end
    return 1;
  endfunction

  // Windows for a run with four cores streaming, data traffic and fabric backpressure
  function void loaded();
    notices_lossy = 1;
    issue_settle = LOADED_SETTLE;
    withdraw_settle = LOADED_SETTLE;
    active_settle = LOADED_SETTLE;
  endfunction

  // Blocks issued lately may still have been waiting in the engine, which then withdrew them
  function void withdraw(pb_top_stream_track track, longint now);
    foreach (blocks[track.core][i]) begin
      if (blocks[track.core][i].track == track && blocks[track.core][i].issued + withdraw_settle > now)
        blocks[track.core][i].strict = 0;
    end
  endfunction

  // The next log line is read now. If it is not surely readable, the stream may end on it and
  // never issue the last entries of the line it is on
  function void check_need(pb_top_stream_track track, longint now);
    int first;
    longint full;
    first = track.need_line * LOG_ENTRIES_PER_LINE;
    full  = track.epoch.full_time(first);
    if (full < 0 || full + SETTLE > now || !track.epoch.surely_readable(first)) track.strict = 0;
  endfunction

  function void touch_slot(pb_top_stream_track track, longint now);
    for (int slot = 0; slot < STREAMS; slot++) begin
      foreach (slots[track.core][slot][i]) if (slots[track.core][slot][i] == track) slot_active[track.core][slot] = now;
    end
  endfunction

  // Issue what the stream would issue now: up to four blocks ahead, pausing after a clear hit bit
  function void advance(pb_top_stream_track track, longint now);
    pb_top_log_epoch epoch;
    epoch = track.epoch;
    while (!track.finished && !track.replaced && stream_en[track.core] && track.ahead < BLOCKS_AHEAD
           && track.paused_on == null && !track.paused_on_line && !track.waiting) begin
      int seq;
      int written;
      pb_top_stream_track freed;
      seq = track.next_seq;
      written = seq / LOG_ENTRIES_PER_LINE;

      // The next log line is read once four or fewer entries remain
      if (seq % LOG_ENTRIES_PER_LINE == LOG_ENTRIES_PER_LINE - BLOCKS_AHEAD - 1) begin
        track.need_time = now;
        track.need_line = written + 1;
        check_need(track, now);
      end

      // Cross into that line only if it was readable when the stream asked for it. The engine
      // asks later than the model when its requests wait, by as much as a withdrawal can take
      if (seq % LOG_ENTRIES_PER_LINE == 0) begin
        longint full;
        longint asked;
        full  = epoch.full_time(seq);
        asked = track.need_line == written ? track.need_time : now;
        if (full < 0 || !epoch.readable(seq) || full > asked + withdraw_settle
            || epoch.damaged.exists(epoch.line_of(seq))) begin
          track.finished = 1;
          track.strict   = 0;
          break;
        end
        if (full + SETTLE > asked) track.strict = 0;
      end
      if (!epoch.readable(seq)) begin
        track.finished = 1;
        track.strict   = 0;
        break;
      end
      track.next_seq++;

      // An entry among the core's recent fetches is skipped. One already in the SVB is skipped
      // too, but with a clear hit bit the stream pauses there until the core fetches the line
      if (recently_fetched(track.core, epoch.addr[seq])) continue;
      if (find_block(track.core, epoch.addr[seq]) != null) begin
        if (!epoch.hit[seq]) begin
          track.paused_on_line = 1;
          track.paused_line = epoch.addr[seq];
        end
        continue;
      end
      // A line whose L1-I bit the core holds is skipped by the bank, used and without a pause. When
      // the pins leave the bit open the engine may have issued a block, so the stream is loose
      case (l1i_presence(track.core, epoch.addr[seq]))
        2: begin
          skips_predicted++;
          skip_track[track.core][epoch.addr[seq]] = track;
          skip_time[track.core][epoch.addr[seq]] = now;
          cfg.note(epoch.addr[seq], now, $sformatf("stream model: skip for core %0d", track.core));
          continue;
        end
        1: begin
          skips_open++;
          track.strict = 0;
          continue;
        end
        default: ;
      endcase
      // With no SVB entry to take, the stream holds the entry until one frees
      if (!make_room(track, now, 0, freed)) begin
        track.waiting = 1;
        track.held_seq = seq;
        track.held_withdrawn = 0;
        held[track.core].push_back(track);
        streams_held++;
        break;
      end
      place(track, seq, now);
      if (freed != null && freed != track) advance(freed, now);
    end
  endfunction

  // A block the stream issues into the entry it took
  function void place(pb_top_stream_track track, int seq, longint now);
    pb_top_stream_block block;
    bit strict;
    strict = track.strict && !owned_elsewhere(track.epoch.addr[seq]);
    block = new(track.epoch.addr[seq], seq, now, strict, track);
    blocks[track.core].push_back(block);
    blocks_predicted++;
    track.issued++;
    track.ahead++;
    if (!track.epoch.hit[seq]) track.paused_on = block;
  endfunction

  // A held entry whose line the core looks up is withdrawn as a skip, without a pause. Otherwise
  // the stream places it once an entry frees, and goes on
  function void resume_waiting(int core, longint now);
    pb_top_stream_track waiting[$];
    for (int i = held[core].size() - 1; i >= 0; i--) begin
      if (!held[core][i].waiting || held[core][i].replaced) held[core].delete(i);
    end
    if (held[core].size() == 0 || !stream_en[core]) return;
    waiting = held[core];
    held[core].delete();
    foreach (waiting[i]) begin
      pb_top_stream_track track;
      pb_top_stream_track freed;
      pb_line_addr_t addr;
      track = waiting[i];
      addr = track.epoch.addr[track.held_seq];
      if (track.held_withdrawn || recently_fetched(core, addr)) begin
        track.waiting = 0;
        held_skipped++;
        cfg.note(addr, now, $sformatf("stream model: held entry of core %0d withdrawn", core));
        advance(track, now);
        continue;
      end
      if (!make_room(track, now, 1, freed)) begin
        held[core].push_back(track);
        continue;
      end
      // The streams take turns for a freed entry, so the order among them is open
      if (waiting.size() > 1) track.strict = 0;
      track.waiting = 0;
      place(track, track.held_seq, now);
      advance(track, now);
      if (freed != null && freed != track) advance(freed, now);
    end
  endfunction

  // Follow the fabric reads of the blocks and release the streams held for an SVB entry
  function void tick(longint now);
    for (int core = 0; core < NUM_CORES; core++) begin
      foreach (blocks[core][i]) begin
        pb_top_stream_block block;
        block = blocks[core][i];
        if (reading(block.addr)) begin
          block.read_seen = 1;
          block.filled = -1;
        end else if (block.read_seen && block.filled < 0) begin
          block.filled = now;
        end
      end
      resume_waiting(core, now);
    end
  endfunction

  // A fabric read of the line is outstanding, so a prefetch of it is pending
  function bit reading(pb_line_addr_t addr);
    int id;
    if (fabric == null || !fabric.txn_by_line.exists(addr)) return 0;
    id = fabric.txn_by_line[addr];
    if (!fabric.txns.exists(id)) return 0;
    return fabric.txns[id].req.op inside {FREQ_READ_SHARED, FREQ_READ_UNIQUE}
        && fabric.txns[id].step inside {pb_top_fabric::STEP_WAIT, pb_top_fabric::STEP_DATA};
  endfunction

  // The core has a fetch of the line out, which claims or consumes its entry
  function bit claimed(int core, pb_line_addr_t addr);
    if (ref_model.cores[core] == null || !ref_model.cores[core].fetch_by_addr.exists(addr)) return 0;
    return ref_model.cores[core].fetch_by_addr[addr] >= 0;
  endfunction

  // The block may still be on its way to the SVB, or its fill may be
  function bit maybe_pending(pb_top_stream_block block, longint now);
    if (block.issued + issue_settle > now) return 1;
    return block.filled >= 0 && block.filled + PREFETCH_SETTLE > now;
  endfunction

  function bit recently_fetched(int core, pb_line_addr_t addr);
    if (ref_model.cores[core] == null) return 0;
    foreach (ref_model.cores[core].recent_fetches[i]) begin
      if (ref_model.cores[core].recent_fetches[i] == addr && !ref_model.cores[core].recent_removed[i])
        return 1;
    end
    return 0;
  endfunction

  // The core's L1-I bit of a line, with the time a prefetch takes to reach the tags
  function int l1i_presence(int core, pb_line_addr_t addr);
    longint settle;
    if (ref_model.cores[core] == null) return 0;
    settle = (issue_settle > SETTLE ? issue_settle : SETTLE) + SETTLE;
    return ref_model.cores[core].l1i_presence(addr, settle, notices_lossy);
  endfunction

  // A prefetch of a line that an L1-D owns is dropped
  function bit owned_elsewhere(pb_line_addr_t addr);
    for (int core = 0; core < NUM_CORES; core++) begin
      if (ref_model.cores[core] == null) continue;
      if (ref_model.cores[core].l1d_state_of(addr) inside {MESI_E, MESI_M}) return 1;
    end
    return 0;
  endfunction

  // A full SVB replaces its least recently used valid block, which ends as discarded. Pending and
  // claimed entries are never taken, and with no other entry the stream waits. The model cannot
  // time every fill, so a block that may still be pending leaves the engine's choice open. A held
  // stream takes only a block that is surely valid
  function bit make_room(pb_top_stream_track track, longint now, bit held, output pb_top_stream_track freed);
    int core;
    int victim;
    int open_victim;
    core = track.core;
    freed = null;
    if (blocks[core].size() < SVB_BLOCKS) return 1;
    victim = -1;
    open_victim = -1;
    foreach (blocks[core][i]) begin
      pb_top_stream_block block;
      block = blocks[core][i];
      if (reading(block.addr) || claimed(core, block.addr)) continue;
      if (maybe_pending(block, now)) begin
        if (open_victim < 0 || block.last_use < blocks[core][open_victim].last_use) open_victim = i;
      end else if (victim < 0 || block.last_use < blocks[core][victim].last_use) begin
        victim = i;
      end
    end
    if (victim < 0) begin
      if (open_victim < 0 || held) return 0;
      victim = open_victim;
      track.strict = 0;
    end
    foreach (blocks[core][i]) begin
      if (i == victim || blocks[core][i].last_use >= blocks[core][victim].last_use) continue;
      if (reading(blocks[core][i].addr) || claimed(core, blocks[core][i].addr)) continue;
      blocks[core][i].strict = 0;
      blocks[core][i].track.strict = 0;
    end
    freed = blocks[core][victim].track;
    freed.strict = 0;
    blocks[core][victim].discarded = 1;
    end_block(blocks[core][victim], now, "discarded", 0);
    return 1;
  endfunction

  // A suspect stands unless an invalidation, a write or a refill of the line explains it
  function bit excused(suspect_t suspect, bit notices_dropped = 0);
    // A notice still waiting or dropped leaves the bit set, and the bank skips the prefetch
    if (victims[suspect.core].exists(suspect.addr)) begin
      foreach (victims[suspect.core][suspect.addr][i]) begin
        longint at;
        at = victims[suspect.core][suspect.addr][i];
        if (at <= suspect.seen && (notices_dropped || at + LOADED_SETTLE >= suspect.issued)) return 1;
      end
    end
    if (invalidations[suspect.core].exists(suspect.addr)) begin
      foreach (invalidations[suspect.core][suspect.addr][i]) begin
        longint at;
        at = invalidations[suspect.core][suspect.addr][i];
        if (at + SETTLE >= suspect.issued && at <= suspect.seen + 4 * SETTLE) return 1;
      end
    end
    if (ref_model.history.exists(suspect.addr)) begin
      foreach (ref_model.history[suspect.addr][i]) begin
        longint at;
        at = ref_model.history[suspect.addr][i].start;
        if (at + SETTLE >= suspect.issued && at <= suspect.seen + SETTLE) return 1;
      end
    end
    if (ref_model.owner_grants.exists(suspect.addr)) begin
      foreach (ref_model.owner_grants[suspect.addr][i]) begin
        longint at;
        at = ref_model.owner_grants[suspect.addr][i];
        if (at + SETTLE >= suspect.issued && at <= suspect.seen) return 1;
      end
    end
    if (fabric.read_times.exists(suspect.addr)) begin
      foreach (fabric.read_times[suspect.addr][i]) begin
        if (fabric.read_times[suspect.addr][i] + SETTLE >= suspect.issued
            && fabric.read_times[suspect.addr][i] <= suspect.seen) return 1;
      end
    end
    return 0;
  endfunction

  // Predicted blocks that never reached the SVB, judged once the invalidations are in. When the
  // block dropped index updates, the tag may hold an older pointer than the newest one sent, so
  // only streams whose pointer was the sole candidate are judged
  function void final_check(bit updates_dropped, bit notices_dropped = 0);
    int missed;
    missed = 0;
    foreach (suspects[i]) begin
      if (excused(suspects[i], notices_dropped) || (updates_dropped && !suspects[i].sole)) continue;
      missed++;
      if (missed <= 8) begin
        fail($sformatf(
             "core %0d fetch of line %0h at cycle %0d missed the SVB, but %s predicted its prefetch at cycle %0d",
             suspects[i].core, suspects[i].addr, suspects[i].seen, suspects[i].what,
             suspects[i].issued));
      end
    end
    if (missed > 8) fail($sformatf("%0d predicted prefetches in all never reached the SVB", missed));
    suspects.delete();
  endfunction

  function void report();
    int streamed;
    streamed = 0;
    foreach (streamed_seen[core]) streamed += streamed_seen[core];
    $display(
        "[stream ref] %0d streams followed (%0d strict), %0d blocks predicted, %0d consumed as predicted, %0d late, %0d streamed answers, %0d fabric prefetch reads, %0d skips predicted, %0d entries left open by the L1-I bit, %0d waits for an SVB entry, %0d held entries skipped",
        streams_started, streams_strict, blocks_predicted, blocks_consumed, blocks_late, streamed,
        fabric_prefetches, skips_predicted, skips_open, streams_held, held_skipped);
  endfunction
endclass
