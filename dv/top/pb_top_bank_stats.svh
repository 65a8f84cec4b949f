// Bank load seen by the bank monitors

class pb_top_bank_stats;
  // Issued operations by kind
  typedef enum int {
    LOAD_FETCH,
    LOAD_DATA,
    LOAD_FILL,
    LOAD_COMPLETION,
    LOAD_SNOOP,
    LOAD_PREFETCH,
    LOAD_LOG,
    LOAD_INDEX,
    LOAD_WALK,
    LOAD_OTHER,
    LOAD_KINDS
  } load_e;

  // Why a queued demand fetch did not issue in a cycle
  typedef enum int {
    WAIT_BEHIND_ISSUED,
    WAIT_BEHIND_WAITING,
    WAIT_RETRIED,
    WAIT_LINE,
    WAIT_STALL,
    WAIT_SLOT_LOW,
    WAIT_SLOT_DATA,
    WAIT_SLOT_FETCH,
    WAIT_SLOT_URGENT,
    WAIT_LANE,
    WAIT_URGENT_ANSWER,
    WAIT_URGENT_SILENT,
    WAIT_DATA,
    WAIT_FETCH,
    WAIT_LOW,
    WAIT_WALK,
    WAIT_REASONS
  } wait_e;

  // Path of one demand fetch through its bank
  typedef struct {
    int core;
    int bank;
    int id;
    pb_line_addr_t addr;
    longint t_push;
    longint t_issue;
    longint t_decide;
    longint t_lane;
    int issues;
    bit in_flight;
    int pending;
    int waits[WAIT_REASONS];
  } fetch_t;

  // Load of every bank in the window
  bit window_open;
  longint window_start;
  longint window_cycles;
  longint loads[NUM_BANKS][LOAD_KINDS];
  longint slot_ops[NUM_BANKS];
  longint silent_ops[NUM_BANKS];
  longint aged_ops[NUM_BANKS];
  longint last_data;

  // Victims that reached each bank, in a fetch or a notice-only transfer, and their cycles
  longint notices_in[NUM_BANKS];
  longint fetch_victims_in[NUM_BANKS];
  longint victim_times[longint][$];
  int victim_wrong_bank;

  // Prefetch and log entries of each core waiting in a bank, and the longest wait seen
  typedef struct {
    pb_req_op_e op;
    int id;
    pb_line_addr_t addr;
    bit stream_start;
    longint t_push;
  } low_entry_t;

  low_entry_t low_waiting[NUM_BANKS][NUM_CORES][$];
  longint low_wait_max[NUM_BANKS][NUM_CORES];
  pb_req_op_e low_wait_max_op[NUM_BANKS][NUM_CORES];
  longint low_pushes[NUM_BANKS][NUM_CORES];
  longint low_starts[NUM_BANKS][NUM_CORES];
  longint low_unmatched;

  // Prefetches answered with a skip, by core and line
  longint skips_seen[longint][$];
  longint skips_total;

  // Fetches in a bank, in queue order, and finished ones by core and line
  fetch_t fetches[$];
  int in_queue[NUM_BANKS][NUM_CORES][$];
  int in_flight[NUM_BANKS][NUM_CORES][$];
  int in_bank[longint];
  int finished[longint][$];

  static function string load_name(load_e kind);
    case (kind)
      LOAD_FETCH: return "fetch";
      LOAD_DATA: return "data";
      LOAD_FILL: return "fill";
      LOAD_COMPLETION: return "completion";
      LOAD_SNOOP: return "snoop";
      LOAD_PREFETCH: return "prefetch";
      LOAD_LOG: return "log";
      LOAD_INDEX: return "index";
      LOAD_WALK: return "walk";
      default: return "notice";
    endcase
  endfunction

  static function string wait_name(wait_e reason);
    case (reason)
      WAIT_BEHIND_ISSUED: return "behind_issued_head";
      WAIT_BEHIND_WAITING: return "behind_waiting_head";
      WAIT_RETRIED: return "issued_and_retried";
      WAIT_LINE: return "line_busy";
      WAIT_STALL: return "set_hold";
      WAIT_SLOT_LOW: return "slot_prefetch_log";
      WAIT_SLOT_DATA: return "slot_demand_data";
      WAIT_SLOT_FETCH: return "slot_other_fetch";
      WAIT_SLOT_URGENT: return "slot_urgent";
      WAIT_LANE: return "lane_room";
      WAIT_URGENT_ANSWER: return "urgent_answering";
      WAIT_URGENT_SILENT: return "urgent_no_answer";
      WAIT_DATA: return "demand_data";
      WAIT_FETCH: return "other_fetch";
      WAIT_LOW: return "aged_low";
      default: return "aged_walk";
    endcase
  endfunction

  static function longint key(int core, longint value);
    return longint'(core) << 48 | value;
  endfunction

  function void open(longint now);
    window_open  = 1'b1;
    window_start = now;
  endfunction

  function void close(longint now);
    window_open   = 1'b0;
    window_cycles = now - window_start;
  endfunction

  // Count one issued operation
  function void note_load(int bank, load_e kind, bit slot, bit silent, bit aged, longint now);
    if (kind == LOAD_DATA) last_data = now;
    if (!window_open) return;
    loads[bank][kind]++;
    slot_ops[bank] += longint'(slot);
    silent_ops[bank] += longint'(silent);
    aged_ops[bank] += longint'(aged);
  endfunction

  function void note_push(int bank, int core, int id, pb_line_addr_t addr, longint now);
    fetch_t record;
    record.core = core;
    record.bank = bank;
    record.id = id;
    record.addr = addr;
    record.t_push = now;
    fetches.push_back(record);
    in_queue[bank][core].push_back(fetches.size() - 1);
    in_bank[key(core, longint'(id))] = fetches.size() - 1;
  endfunction

  // An entry enters a core's low queue of a bank
  function void note_low_push(int bank, int core, pb_bank_req_t req, longint now);
    low_entry_t entry;
    entry.op = req.op;
    entry.id = int'(req.id);
    entry.addr = req.addr;
    entry.stream_start = req.stream_start;
    entry.t_push = now;
    low_waiting[bank][core].push_back(entry);
    low_pushes[bank][core]++;
    low_starts[bank][core] += longint'(req.stream_start);
  endfunction

  // The answer of a low entry leaves on the prefetch lane. A log write is answered by its ack and
  // the log writes of a core stay in order, a prefetch or log read is found by its ID
  function void note_low_answer(int bank, int core, pb_lane_beat_t beat, longint now);
    pb_req_op_e op;
    case (beat.kind)
      LB_PREFETCH_DATA, LB_PREFETCH_DROP, LB_PREFETCH_SKIP: op = RQ_PREFETCH;
      LB_LOG_DATA: op = RQ_LOG_READ;
      LB_LOG_ACK: op = RQ_LOG_WRITE;
      default: return;
    endcase
    if (beat.kind == LB_PREFETCH_SKIP) begin
      skips_seen[key(core, longint'(beat.addr))].push_back(now);
      skips_total++;
    end
    foreach (low_waiting[bank][core][position]) begin
      low_entry_t entry;
      longint waited;
      entry = low_waiting[bank][core][position];
      if (entry.op != op || (op != RQ_LOG_WRITE && entry.id != int'(beat.id))) continue;
      waited = now - entry.t_push;
      if (waited > low_wait_max[bank][core]) begin
        low_wait_max[bank][core] = waited;
        low_wait_max_op[bank][core] = op;
      end
      low_waiting[bank][core].delete(position);
      return;
    end
    low_unmatched++;
  endfunction

  // Skips of a core's line in a window of cycles
  function int skips_between(int core, pb_line_addr_t addr, longint first, longint last);
    int count;
    count = 0;
    if (!skips_seen.exists(key(core, longint'(addr)))) return 0;
    foreach (skips_seen[key(core, longint'(addr))][i]) begin
      count += skips_seen[key(core, longint'(addr))][i] >= first
          && skips_seen[key(core, longint'(addr))][i] <= last;
    end
    return count;
  endfunction

  // Forget the longest waits, for a new phase of a test
  function void clear_low_waits();
    foreach (low_wait_max[bank, core]) low_wait_max[bank][core] = 0;
  endfunction

  // A notice-only transfer names a victim of an SVB hit
  function void note_notice(int bank, int core, pb_line_addr_t victim, longint now);
    notices_in[bank]++;
    note_victim_time(bank, core, victim, now);
  endfunction

  function void note_victim(int bank, int core, pb_line_addr_t victim, longint now);
    fetch_victims_in[bank]++;
    note_victim_time(bank, core, victim, now);
  endfunction

  function void note_victim_time(int bank, int core, pb_line_addr_t victim, longint now);
    if (int'(pb_addr_bank(victim)) != bank) begin
      victim_wrong_bank++;
      $display("ERROR [bank %0d] cycle %0d: victim %0h of core %0d reached the wrong bank", bank, now,
               victim, core);
    end
    victim_times[key(core, longint'(victim))].push_back(now);
  endfunction

  // Victims of a core's line that reached its bank in a window of cycles
  function int victims_between(int core, pb_line_addr_t addr, longint first, longint last);
    int count;
    count = 0;
    if (!victim_times.exists(key(core, longint'(addr)))) return 0;
    foreach (victim_times[key(core, longint'(addr))][i]) begin
      longint at;
      at = victim_times[key(core, longint'(addr))][i];
      count += at >= first && at <= last;
    end
    return count;
  endfunction

  // Charge one cycle to every fetch queued in a bank for one core. The oldest fetch not in
  // the pipeline takes the reason of the queue when the queue offers it, and otherwise
  // waits behind the fetch in flight ahead of it. A fetch further back waits behind a head.
  function void note_wait(int bank, int core, wait_e head_reason, bit offered_valid);
    bit offered;
    bit ahead_in_flight;
    offered = 1'b0;
    ahead_in_flight = 1'b0;
    foreach (in_queue[bank][core][position]) begin
      int index;
      index = in_queue[bank][core][position];
      if (fetches[index].in_flight) begin
        fetches[index].pending++;
        ahead_in_flight = 1'b1;
      end else if (!offered) begin
        if (ahead_in_flight && !offered_valid) begin
          fetches[index].waits[WAIT_BEHIND_ISSUED]++;
        end else begin
          fetches[index].waits[head_reason]++;
        end
        offered = 1'b1;
      end else begin
        fetches[index].waits[ahead_in_flight ? WAIT_BEHIND_ISSUED : WAIT_BEHIND_WAITING]++;
      end
    end
  endfunction

  // Mark the picked fetch in flight, found by its id
  function void note_issue(int bank, int core, int id, longint now);
    foreach (in_queue[bank][core][position]) begin
      int index;
      index = in_queue[bank][core][position];
      if (fetches[index].id == id && !fetches[index].in_flight) begin
        fetches[index].t_issue = now;
        fetches[index].issues++;
        fetches[index].in_flight = 1'b1;
        in_flight[bank][core].push_back(index);
        return;
      end
    end
  endfunction

  // The pipeline decides in issue order. A retry charges the cycles in the pipeline to the
  // queue, and a decision takes the fetch out of the queue.
  function void note_feedback(int bank, int core, bit retry);
    int index;
    if (in_flight[bank][core].size() == 0) return;
    index = in_flight[bank][core].pop_front();
    fetches[index].in_flight = 1'b0;
    if (retry) begin
      fetches[index].waits[WAIT_RETRIED] += fetches[index].pending;
    end else begin
      foreach (in_queue[bank][core][position]) begin
        if (in_queue[bank][core][position] == index) begin
          in_queue[bank][core].delete(position);
          break;
        end
      end
    end
    fetches[index].pending = 0;
  endfunction

  function void note_decide(int core, int id, longint now);
    if (in_bank.exists(key(core, longint'(id)))) fetches[in_bank[key(core, longint'(id))]].t_decide = now;
  endfunction

  function void note_lane(int core, int id, longint now);
    int index;
    if (!in_bank.exists(key(core, longint'(id)))) return;
    index = in_bank[key(core, longint'(id))];
    in_bank.delete(key(core, longint'(id)));
    fetches[index].t_lane = now;
    finished[key(core, longint'(fetches[index].addr))].push_back(index);
  endfunction

  // Find the fetch of a line that entered its bank within a core's request
  function int find(int core, pb_line_addr_t addr, longint t0, longint t_first);
    longint line_key;
    line_key = key(core, longint'(addr));
    if (!finished.exists(line_key)) return -1;
    foreach (finished[line_key][position]) begin
      int index;
      index = finished[line_key][position];
      if (fetches[index].t_push >= t0 && fetches[index].t_lane <= t_first) return index;
    end
    return -1;
  endfunction
endclass
