Design review
=============

Before design work started, the architecture of the block was reviewed by
working concrete cases through it: operations meeting on the same state, full
queues, errors and resets in mid-operation, and the throughput budgets. The
findings DR-1 to DR-15 came from that review and SR-1 to SR-4 from a second
one. TR-1 to TR-5 came from working cases through the exact L1-I presence, the
prefetch skip and the stream start order. The protocol models then found one
more case (PM-1), and the bank testbench and a reading of the bank RTL against
the specification found the faults BT-1 to BT-7. Top-level tests at the ports
later found TT-1 to TT-3. Each fix below is part of the design as specified in
*Interface* and *Microarchitecture*, and no requirement was eased to make a
case pass.

The tests are named as in the ``tests.txt`` files, and the model runs and
their results are those of *Protocol models*. A test passes when it passes at
its listed seed in both simulators. A known issue is a test that is listed and
run but fails or is marked ``known-issue``, and *Known issues* gives the
reason. A planned test is described in *Test plan* but not written yet.

Review findings
---------------

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 26 20 13

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - DR-1
     - A prefetch of X wins arbitration in the cycle that a ReadUnique of X
       allocates its tracker, misses the tracker, and returns old data that
       no invalidation reaches. Two demand misses a slot apart likewise
       allocate two MSHRs.
     - High
     - The MSHR and tracker match in T2 includes allocations made by
       operations ahead in the pipeline.
     - ``tc_same_line_back_to_back_bank``, ``tc_miss_miss_same_line``,
       ``tc_write_prefetch_same_line`` (bank). ``tc_same_line_back_to_back``
       (top). Model runs ``pipe_no_match_ahead`` and
       ``pipe_prefetch_no_ahead``
     - Pass
   * - DR-2
     - A fetch takes X from the SVB, an InvalidateI for X then finds no entry
       and the write completes, and the old X reaches the L1-I afterwards.
     - High
     - SVB-hit data and InvalidateI snoops leave the port through one ordered
       queue.
     - ``tc_svb_hit_vs_invalidate`` (top), ``tc_svb_kill_vs_lookup``
       (stream unit bench). Model run ``msg_unordered_iqueue``
     - Pass
   * - DR-3
     - A miss picks as victim a line whose external snoop is still collecting
       the owner's data, and the stale L2 copy is written back after the
       snoop response.
     - High
     - Ways whose line has an active tracker are not eligible as victims.
     - ``tc_victim_under_snoop`` (bank)
     - Pass
   * - DR-4
     - A fetch that hits a pending SVB entry is counted as consumed, and the
       block is counted again when its data is consumed or invalidated.
     - Medium
     - The claimed state. A claimed entry waits for its data and is counted
       once, and a kill or drop sends the fetch to the bank.
     - ``tc_svb_claim``, ``tc_svb_claim_drop`` and ``rt_stream_1`` to ``_4``
       (stream unit bench). ``tc_claimed_entry_accounting`` (top)
     - Pass. The training pass lost the fetches just after its head, because
       a stream that found its next log line still being packed ended without
       issuing the entries it held. It now issues them first
       (``tc_stream_range_drain``, stream unit bench)
   * - DR-5
     - A stream reads a log line of another share before the write of that
       line and replays the previous lap.
     - Medium
     - A line is readable only after the bank acknowledges its write, and
       each line carries its core number and a lap bit that the stream
       checks.
     - ``tc_stream_check_fail`` and ``tc_stream_wrap`` (stream unit bench).
       ``tc_log_read_behind_writer`` (top)
     - Pass
   * - DR-6
     - A prefetched line with an uncorrectable granule is returned as good on
       an SVB hit.
     - High
     - Eight poison bits per SVB entry in flops, returned on a hit.
     - ``tc_svb_poison`` (stream unit bench)
     - Pass
   * - DR-7
     - A stuck correctable tag bit makes all operations on that set,
       fills included, replay forever.
     - High
     - The pipeline stalls, decides on the corrected row and rewrites it
       without replay. A repeat after the rewrite is reported as hard.
     - ``tc_stuck_tag_bit`` (bank)
     - Pass
   * - DR-8
     - While a log way is being added, a core masked to that way alone falls
       back to all non-log ways, fills the new way, and the log writer later
       overwrites the line.
     - High
     - The way is marked pending-log first, which removes it from all
       allocation including the fallback.
     - ``tc_log_grow_bank`` (bank). ``tc_log_grow_masked_core`` (top)
     - Pass
   * - DR-9
     - After a reset the fabric returns data for an ID whose MSHR is free or
       reused, so the line hangs at the home or is installed as the wrong
       line.
     - High
     - The cores and the fabric endpoint are reset with the block. Data or a
       completion for an ID with no live MSHR is acknowledged, dropped and
       reported.
     - ``tc_stray_fabric_response`` (bank). ``tc_reset_reads_outstanding``
       (top)
     - Pass
   * - DR-10
     - A dropped or invalidated prefetch never gives back its place in the
       stream's allowance, and the stream slowly stops prefetching.
     - Medium
     - The count of blocks ahead drops on each ending (consumed, discarded,
       invalidated, dropped).
     - ``tc_stream_generation`` and ``rt_stream_1`` to ``_4`` (stream unit
       bench), and an assertion on the count. ``tc_stream_allowance`` (top)
     - Pass
   * - DR-11
     - A one-port SVB RAM spends two write and two read cycles per served
       block, halving the streaming rate, and a fill beat during a hit read
       has no port.
     - High
     - The SVB data store has one read and one write port.
     - ``tc_svb_fill_and_hit`` (stream unit bench). ``tc_svb_full_rate``
       (top)
     - Pass
   * - DR-12
     - Fetches that hit a block whose prefetch is still queued are sent to
       the bank as demand, doubling bank and lane traffic.
     - High
     - The fetch claims the entry and waits, and the port promotes the
       queued prefetch to demand priority.
     - ``tc_demand_meets_prefetch_mshr_bank`` (bank, the bank side of a
       promotion), ``tc_svb_claim`` (stream unit bench),
       ``tc_prefetch_promote`` and ``tc_late_prefetch_claim`` (top)
     - Bank, stream unit and ``tc_prefetch_promote`` pass.
       ``tc_late_prefetch_claim`` passes
   * - DR-13
     - Fetch data, SVB fills, log data and drops on one lane per core exceed
       a beat per cycle, and demand data waits past 20 cycles.
     - High
     - A separate prefetch lane carries fills, drops and log data.
     - ``tc_loaded_latency`` (top)
     - Known issue (target missed)
   * - DR-14
     - An index update per logged miss on a one-port tag RAM needs about 2.5
       tag slots per fetch miss, aged requests then pre-empt demand and the
       loaded latency target is missed.
     - High
     - A tag RAM with one read and one write port, one tag operation per
       cycle with data operations every second cycle, and aged requests
       joining the demand round robin.
     - ``tc_index_drop_bank`` and ``tc_aging`` (bank). ``tc_index_drop``
       and ``tc_loaded_latency`` (top), the latter with the index update
       drop count
     - Bank tests pass. ``tc_index_drop`` passes. ``tc_loaded_latency``
       passes in both simulators (19 cycles, commit ``e06ad79``)
   * - DR-15
     - Sixteen writeback lines held about 54 cycles each allow 8.5 GB/s, so a
       copy loop with modified victims runs at 60% of the fabric rate.
     - Medium
     - 32 writeback lines.
     - ``tc_writeback_throughput`` (top)
     - Pass
   * - SR-1
     - A core re-reads a line whose modified data waits in the writeback
       buffer with its tag already invalid, and a new fabric read overtakes
       the WriteBack and returns stale memory.
     - High
     - The MSHR owns its writeback until the fabric completes it, and its
       line match covers the victim line, so the read waits.
     - ``tc_reread_writeback_buffer`` and ``tc_victim_reread`` (bank). Model
       run ``msg_no_victim_match``
     - Pass
   * - SR-2
     - A delayed WriteBack of X reaches the home after another cluster has
       taken X through a SnoopUnique, stored to it and written it back, and
       overwrites memory with stale data.
     - High
     - A SnoopUnique turns a WriteBack not yet sent into an Evict. A WriteBack
       already sent completes at the home without writing memory, because
       the block is no longer the owner.
     - ``tc_stale_writeback_after_snoop`` and ``tc_late_writeback`` (bank).
       Model run ``msg_no_home_owner_check``
     - Pass
   * - SR-3
     - A fabric maintenance request is outstanding with nothing holding the
       line. Holding a tracker deadlocks against an external snoop, while
       releasing it lets a late MakeInvalid undo a later ReadUnique.
     - High
     - The request is held in a CMO MSHR with a transaction of its own. Core
       requests to the line wait for it, and external snoops are answered
       from the present state without waiting.
     - ``tc_cmo_outstanding_snoop``, ``tc_late_make_invalid`` and
       ``tc_cmo_snoop_deadlock`` (bank). Model runs ``msg_cmo_released`` and
       ``msg_cmo_holds_tracker``
     - Pass
   * - SR-4
     - Endings of blocks issued by a stream's previous occupant change the
       count of blocks ahead of the stream that replaced it.
     - Medium
     - Each stream has a generation number that increments on replacement,
       and the count is cleared then. Log data of another generation does not
       touch the stream, and an ending counts only for a block the stream
       itself issued into that SVB entry (ST-1).
     - ``tc_stream_generation`` and ``tc_stream_gen_alias`` (stream unit
       bench). ``tc_stream_replacement_generation`` (top)
     - Pass

Protocol model finding
----------------------

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 26 20 13

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - PM-1
     - A core that owns X fetches X, and the fetch allocates a tracker to
       downgrade it. Another core's ReadShared of X one cycle behind misses
       that allocation, finds the owner in the unchanged row and allocates a
       second tracker on X, so the owner is snooped twice.
     - High
     - The same rule as DR-1. The T2 match covers tracker allocations of the
       operation one cycle ahead as well as MSHR allocations.
     - ``tc_fetch_read_same_line`` (bank). Model run
       ``pipe_no_tracker_ahead``
     - Pass

Faults found in the bank
------------------------

BT-1, BT-2, BT-5, BT-6 and BT-7 were found by the bank testbench. BT-3 and
BT-4 were found by reading the bank RTL against the specification, and no test
failed on them before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 26 20 13

   * - ID
     - Failing case
     - Severity
     - Rule of the design
     - Covered by
     - Status
   * - BT-1
     - An external snoop answered from the writeback buffer leaves the bank
       while the push of the writeback it names is still held by
       backpressure, so the buffer is asked for an entry it does not hold.
     - High
     - An answer from the writeback buffer (``SNRSP_WB_BUF``) leaves the bank
       only after every writeback push queued before it has been taken by the
       writeback buffer.
     - ``rt_bank_mixed_1``, ``rt_bank_mixed_2`` and
       ``tc_reset_mid_traffic_bank`` (bank)
     - Pass
   * - BT-2
     - A ReadUnique that replays after a shared fill allocates a new MSHR and
       sends its fabric read while the fill's CompAck is still held by
       backpressure, so two transactions on one line are open at the home.
     - High
     - While an MSHR of a line owes its CompAck, an MSHR allocated for that
       line holds its fabric request until the CompAck is transferred, and
       core requests, victims and walker flushes stay off that line and way.
     - ``rt_bank_mixed_1`` and ``rt_bank_mixed_2`` (bank).
       ``tc_same_line_after_fill`` (top)
     - Pass
   * - BT-3
     - A CboInval of a modified line wrote the data back before MakeInvalid,
       where the specification discards it.
     - Low
     - A CboInval of a line present in the cluster drops modified data from
       the array or the owner, pushes an Evict and then sends MakeInvalid.
     - ``tc_cbo_ops_bank``, ``tc_cmo_outstanding_snoop`` and
       ``tc_late_make_invalid`` (bank)
     - Pass
   * - BT-4
     - A core WriteBack was decided while an MSHR held its line, against the
       rule that every core request waits for an active MSHR on its line.
     - Low
     - A core WriteBack waits like every core request while an MSHR or a
       tracker holds its line.
     - ``rt_bank_mixed_1`` to ``_3`` and ``tc_data_ops_bank`` (bank). No
       directed test targets the wait
     - Pass
   * - BT-5
     - A SnoopUnique that meets a line with a WriteClean outstanding is
       answered from the writeback buffer, so the L1-D copies and the tag
       stay valid and the WriteClean becomes an Evict.
     - High
     - The writeback buffer answers an external snoop only when the tag
       misses. A tag hit is answered from the tags, with data while a
       WriteClean of the line is outstanding.
     - ``rt_bank_mixed_3`` and ``tc_ext_snoop_states`` (bank)
     - Pass
   * - BT-6
     - A fill pulsed the fill event twice.
     - Low
     - Each fill raises the fill event once.
     - ``tc_bank_hit_latency`` (bank)
     - Pass
   * - BT-7
     - The walker queue never aged, so under steady demand traffic to a set
       a walker flush of that set never issued and was answered only once
       the traffic stopped.
     - High
     - A walker queue head that has waited ``AGING_LIMIT`` cycles joins the
       demand round robin, like an aged low-queue head.
     - ``tc_walk_flush_bank`` and ``tc_log_grow_bank`` (bank),
       ``tb_pb_bank_arb`` (unit)
     - Pass

Faults found in the streaming units
-----------------------------------

ST-1 was found while the SVB was built, by reasoning about the generation
numbers, and ST-2 while the log writer was built. ST-3 came from the discards
by cause that the coverage tests print.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 26 20 13

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - ST-1
     - A stream is replaced four times while a block of its first occupant
       still sits in the SVB. The two-bit generation has come round, so that
       block's ending matches the current occupant and lowers its count of
       blocks ahead, which then under-counts the blocks really issued.
     - Medium
     - An ending counts only if the stream has that SVB entry among its own
       outstanding blocks, so the generation only filters log data and the
       check against the entry is exact.
     - ``tc_stream_gen_alias`` and ``rt_stream_2`` (stream unit bench)
     - Pass
   * - ST-2
     - Two log lines of one core are written to different banks and the
       second is acknowledged first. A window that advanced on each
       acknowledgment would show the first line as readable before its write
       has landed, and a stream would read last lap's entries.
     - High
     - The writer numbers its writes and advances ``ack_ptr`` only over
       acknowledged lines in order.
     - ``tc_stale_pointer_resize`` (top), ``tc_stream_wrap`` (stream unit
       bench)
     - Pass
   * - ST-3
     - A stream starts about 40 cycles after its demand miss. In that time
       the core fetches the next lines of the sequence itself, through
       demand and next-line fetches, and the stream then prefetches them
       anyway. The blocks are never used and are discarded, which keeps the
       call-graph traces above the discard limit.
     - Medium
     - The stream engine keeps the last 16 lines the core looked up in the
       SVB and skips a logged line among them as used, without a pause.
     - ``tc_stream_coverage_callgraph`` (top), ``rt_stream_1`` to ``_5``
       (stream unit bench)
     - Pass

Review of the issue register and the filter of recent fetch lines
------------------------------------------------------------------

The registered issue decision of the bank and the filter of each core's last
16 fetch lines were reviewed from the requirements, *Interface* and
*Microarchitecture* alone. RV-1, RV-2 and the wording of RV-5 were checked
against the RTL and the documents were corrected, and RV-6, RV-7 and RV-8 are
fixed in the RTL.
The other findings have not yet been settled and are listed in *Known issues*.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 26 20 13

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - RV-1
     - An operation held in A1 behind a stall in T1 decides on the row read
       before the hold, so a T3 write to its set during the hold is lost.
     - High as written
     - None needed in the RTL. During a stall the tag RAM reads the held T1
       set again, and the A1 operation reads its row in the cycle the stall
       ends. *Microarchitecture* now says so.
     - ``rt_bank_mixed_1`` and ``rt_bank_mixed_2`` (bank), with stalls on
       one set
     - Document fixed
   * - RV-2
     - Two prefetches allocate the fourth and fifth prefetch MSHR in T3 of
       consecutive data slots, because the limit adds last cycle's count to
       the allocation in T3 only.
     - Medium as written
     - None needed in the RTL. The count of last cycle already includes the
       allocation made in that cycle, and *Microarchitecture* now says so.
     - The MSHR assertions on the prefetch and maintenance limits, in every
       bank test
     - Document fixed
   * - RV-3
     - The issue register adds a cycle to every bank access, so the loaded
       latency and the aging windows of the reference model grow by one.
     - Medium
     - The windows use six cycles a pick, 280 cycles in all, and the loaded
       latency is listed at 24 cycles.
     - ``tc_loaded_latency``, ``rt_top_streaming_1`` to ``_3``
     - Windows fixed, target missed
   * - RV-4
     - A prefetch MSHR offer that waits for lane room keeps a newly ready
       demand MSHR from being offered.
     - Low
     - A ready demand MSHR replaces a non-demand offer that was not taken.
     - ``tc_demand_offer_first`` (top)
     - Open. ``tc_demand_offer_first`` passes in both simulators, with no
       demand fill more than one cycle later than on an idle bank. It sees
       only the pins, so it cannot show that a prefetch offer waited for
       lane room when a demand fill came, and the finding stands
   * - RV-5
     - The documents read as if A picked nothing whenever I is full, and leave
       out the operation held in T1 from the row select.
     - Low
     - *Microarchitecture* corrected for both. Whether the pick after a take
       excludes the taken MSHR request is not yet written down.
     - ``tb_pb_bank_arb``, ``tb_pb_mshr``
     - Partly fixed
   * - RV-6
     - A logged line with a clear hit bit that another stream already holds
       in the SVB is skipped, so the stream does not pause there although the
       core may turn away at that line.
     - Medium
     - Pause on a skipped entry with a clear hit bit unless the line is among
       the recent fetch lines, and resume at the core's next lookup of that
       line. *Interface* and the reference model follow the same rule.
     - ``tc_stream_skip_pause`` (stream unit bench)
     - Fixed
   * - RV-7
     - A line in the filter is invalidated in the L1-I by a store of another
       core, and a stream then skips it, so the core misses it again.
     - Low
     - Remove a line from the filter when an InvalidateI for it enters the
       ordered queue. *Interface*, section Streams, and both reference
       models follow the same rule.
     - ``tc_filter_invalidated_line`` (top)
     - Fixed
   * - RV-8
     - A stream probes a line before the core looks it up, waits for an SVB
       entry, and allocates the line after the core has fetched it.
     - Low
     - Compare each lookup with the waiting allocation and withdraw a match
       as a skip. A lookup in the probe's own cycle is compared with the
       probed line as well, since the filter takes it only at the end of that
       cycle.
     - ``tc_stream_withdraw_lookup`` (stream unit bench),
       ``tc_stream_wait_lookup`` (top)
     - Fixed
   * - RV-9
     - *Interface* and *Microarchitecture* word the skip rule differently
       (what "counts as used" means, repeated lookups, pending and claimed
       entries, and the reset of the filter).
     - Low
     - One wording in *Interface*, with the counters named.
     - ``tc_skip_rule`` (top), on the cases that *Interface* settles
     - Open. ``tc_skip_rule`` passes in both simulators. Repeated
       lookups of one line, claimed entries and the reset of the filter are
       not settled by *Interface* and are not tested

L1-I victim notices, the prefetch skip and the stream start
-----------------------------------------------------------

The victim notices, the skip and the new stream start order were checked by
working cases through *Interface* before the RTL was changed. In every case
worked, an L1-I copy stayed covered by its core's L1-I bit or by its SVB bit.
The fixes below are part of *Interface*, sections L1-I presence, Streams and
Requests that meet.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 26 20 13

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - TR-1
     - The L1-I gives up X as the victim of a fetch of Y, and the notice for
       X waits at the lowest priority. The stream prefetches X, the core
       fetches X, claims the pending entry and promotes the prefetch, which
       reaches the tags ahead of the notice, finds the L1-I bit set and is
       skipped. The skip frees the claimed entry, and the fetch hangs.
     - High
     - A promoted prefetch is never skipped, and a skip that finds its entry
       claimed is handled as a drop. A promotion carries its fetch's victim
       and drops a waiting notice of its line.
     - ``tc_skip_claimed_entry`` and ``tc_skip_claimed_entry_dropped`` (top),
       the sequence with the notice waiting and with it dropped
     - Pass. With the notice dropped, the skip meets the claimed entry in most
       rounds and the fetch is read from the L2
   * - TR-2
     - At 0.25 fetch-channel transfers per bank per cycle with 80 % SVB
       service, fetches, notices for both the served line and the victim of
       each SVB hit, prefetches, discards, index updates and log traffic need
       1.07 tag operations per bank per cycle before any data traffic. About
       a quarter of the notices and index updates drop, and each dropped
       notice later skips a prefetch that the core needed.
     - High
     - The served line of an SVB hit gets its L1-I bit from the index update
       that the log writer already sends to the same set, so the SVB-hit
       transfer carries only the victim. That brings the load to about 0.87
       operations per bank per cycle.
     - ``tc_loaded_latency``, ``tc_stream_coverage_callgraph`` and
       ``tc_stream_coverage_riscv`` (top), which print the notices and index
       updates dropped
     - Pass for the loaded latency and the call-graph traces, which meet
       their targets in both simulators. The counts are printed (17 notices
       and 2 index updates dropped in ``tc_loaded_latency``, none in the
       call-graph and RISC-V tests, second simulator, commit ``e06ad79``).
       ``tc_stream_coverage_riscv`` misses its coverage target, as *Known
       issues* gives
   * - TR-3
     - With the data slots full of demand, a core's prefetch and log queue in
       a bank is served only by aging. A core that starts a stream every 16
       cycles puts a new log read or prefetch ahead of the older entries
       about every 26 cycles, so an older prefetch and a log write never
       reach the head, the log writer's buffers fill and retire reports drop.
     - Medium
     - New-stream traffic never goes ahead of an entry that has waited 64
       cycles since it arrived.
     - ``tc_stream_start_storm`` (top), a stream start storm beside an old
       prefetch and a log write in one bank, with the aging bound checked
     - Pass. The longest wait of a low queue entry is 130 cycles in the
       second simulator and 150 in Verilator, against a bound of 384
   * - TR-4
     - A stream replays a segment whose next four lines are all in the L1-I,
       issues four prefetches and has all four skipped. Its count stays at
       four and it never issues again, while the replacement order keeps it
       as a streaming stream.
     - Medium
     - A skip is a fifth ending that returns the allowance, except for an
       entry already killed, whose kill is its only ending.
     - ``tc_skip_allowance`` (top), a stream over lines held in the L1-I,
       with the count assertion
     - Pass
   * - TR-5
     - A paused stream owns the block it paused on, and under the new
       replacement order it is the stream replaced, so the new stream's
       count would drop when that block is consumed.
     - Medium
     - None needed. Blocks and log reads carry the stream's generation, and
       an ending counts only for a block the stream itself issued (SR-4).
     - ``tc_stream_replacement_generation`` (top), with paused streams
       replaced
     - Pass

Faults found by the top-level tests
-----------------------------------

TT-1 to TT-3 were found by top-level tests driven at the ports. Each fix was
checked by a test that fails on the RTL before it.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 26 20 13

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - TT-1
     - A modified line becomes the victim of a miss while the fabric holds
       data out. Its WriteBack waits in the writeback buffer, and a
       ``FLUSH_ALL``, ``FLUSH_SET_WAY`` or ``GROW_LOG`` written 20 cycles
       later reads ``DONE`` with that WriteBack never sent. The engine
       waited only for the write-backs of its own walker MSHRs.
     - High
     - While a flushing command walks, every bank marks each MSHR with a
       live write-back. After the last answer the engine waits until every
       marked write-back has been completed by the fabric. Nothing is marked
       after the walk, so traffic cannot hold the command off.
     - ``tc_flush_done_held_writeback``, ``tc_flush_done_held_cbo``,
       ``tc_flush_done_victim_traffic`` (top), ``tb_pb_maint``,
       ``tb_pb_mshr`` (unit)
     - Pass
   * - TT-2
     - A stray completion is taken in the cycle of a fill's first poisoned
       beat. The bank sent one error record a cycle, so the fill's
       ``POISON_FILL`` was lost, and a poisoned second beat did not report it
       either. Unexpected snoop answers of several cores, a corrected and an
       uncorrectable granule in one beat, and reports of two units of a bank
       in one cycle were lost the same way.
     - Medium
     - Every unit of a bank reports the number and the kinds of its reports
       in a cycle with the record of highest priority, the bank adds them up,
       and the error log counts them all. ``FABRIC_ID_ERROR`` adds both stray
       transfers that a bank takes in one cycle.
     - ``tc_poison_meets_stray`` (top), ``tc_error_meet_bank`` (bank),
       ``tb_pb_mshr``, ``tb_pb_coh``, ``tb_pb_data_pipe``, ``regs_full``
       (unit)
     - Pass
   * - TT-3
     - The fabric holds the response channel while it sends eight stray read
       messages to one bank. The bank queued the CompAcks it owed in two
       entries and dropped the rest, so only five were sent.
     - Medium
     - A bank's queue of owed CompAcks holds three, and from two in use the
       bank holds the fabric's read data ready low, so no stray beat 1 can
       find the queue full.
     - ``tc_stray_compacks_held`` (top), ``tb_pb_mshr``,
       ``tb_pb_fabric_if`` (unit)
     - Pass

Rules that complete the review
------------------------------

The fixes above rest on these rules of the design:

* A core starts with zero fetch and data credits and receives them as pulses
  once the block is ready, so no port takes a request during reset or the tag
  initialization walk.
* A writeback belongs to the MSHR of its victim until the fabric completes
  it, and that MSHR's line match covers the victim line until then.
* A Cbo operation is held in a CMO MSHR from its local step until the
  fabric completes the maintenance request, and the write that precedes it
  completes before that request is sent.
* No second fabric request on a line is sent before the CompAck of the
  previous read of that line has left the fabric pins.
* Streams carry a two-bit generation number, and prefetch and log read IDs
  carry it with the SVB entry or stream. An ending counts only for a block
  the stream itself issued into that entry.
* The hazard match is made in T2 against registered state that already holds
  the allocation of the operation one cycle ahead.
* A correctable tag error is handled in place by a one-cycle stall and is
  never replayed through arbitration.
* An aged low-queue or walker head joins the demand round robin and does not
  pre-empt demand.
* External snoops have a separate queue and a reserved tracker in each bank and
  never wait for an MSHR. The writeback buffer answers one only on a tag miss,
  and only once the push of the entry it names has reached the buffer.
