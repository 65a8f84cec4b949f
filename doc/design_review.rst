Design review
=============

Before design work started, the architecture of the block was reviewed by
working concrete cases through it: operations meeting on the same state, full
queues, errors and resets in mid-operation, and the throughput budgets. The
findings DR-1 to DR-15 came from that review and SR-1 to SR-4 from a second
one. Each fix below is part of the design as specified in *Interface* and
*Microarchitecture*, and no requirement was eased to make a case pass.

None of the covering tests exists yet. Each is planned in *Test plan*, and its
status there is "planned, not written yet". The protocol model runs are
described in *Protocol models*.

.. list-table::
   :header-rows: 1
   :widths: 6 32 7 31 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A prefetch of X wins arbitration in the cycle that a ReadUnique of X
       allocates its tracker, misses the tracker, and returns old data that
       no invalidation reaches. Two demand misses a slot apart likewise
       allocate two MSHRs.
     - High
     - The MSHR and tracker match in T2 includes allocations made by
       operations ahead in the pipeline.
     - ``tc_same_line_back_to_back`` (bank and top testbenches), pipeline
       protocol model
   * - DR-2
     - A fetch takes X from the SVB, an InvalidateI for X then finds no entry
       and the write completes, and the old X reaches the L1-I afterwards.
     - High
     - SVB-hit data and InvalidateI snoops leave the port through one ordered
       queue.
     - ``tc_svb_hit_vs_invalidate`` (top)
   * - DR-3
     - A miss picks as victim a line whose external snoop is still collecting
       the owner's data, and the stale L2 copy is written back after the
       snoop response.
     - High
     - Ways whose line has an active tracker are not eligible as victims.
     - ``tc_victim_under_snoop`` (bank)
   * - DR-4
     - A fetch that hits a pending SVB entry is counted as consumed, and the
       block is counted again when its data is consumed or invalidated.
     - Medium
     - The claimed state. A claimed entry waits for its data and is counted
       once, and a kill or drop sends the fetch to the bank.
     - ``tc_claimed_entry_accounting`` (top)
   * - DR-5
     - A stream reads a log line of another share before the write of that
       line and replays the previous lap.
     - Medium
     - A line is readable only after the bank acknowledges its write, and
       each line carries its core number and a lap bit that the stream
       checks.
     - ``tc_log_read_behind_writer`` (top)
   * - DR-6
     - A prefetched line with an uncorrectable granule is returned as good on
       an SVB hit.
     - High
     - Eight poison bits per SVB entry in flops, returned on a hit.
     - ``tc_svb_poison`` (top)
   * - DR-7
     - A stuck correctable tag bit makes all operations on that set,
       fills included, replay forever.
     - High
     - The pipeline stalls, decides on the corrected row and rewrites it
       without replay. A repeat after the rewrite is reported as hard.
     - ``tc_stuck_tag_bit`` (bank)
   * - DR-8
     - While a log way is being added, a core masked to that way alone falls
       back to all non-log ways, fills the new way, and the log writer later
       overwrites the line.
     - High
     - The way is marked pending-log first, which removes it from all
       allocation including the fallback.
     - ``tc_log_grow_masked_core`` (top)
   * - DR-9
     - After a reset the fabric returns data for an ID whose MSHR is free or
       reused, so the line hangs at the home or is installed as the wrong
       line.
     - High
     - The cores and the fabric endpoint are reset with the block. Data or a
       completion for an ID with no live MSHR is acknowledged, dropped and
       reported.
     - ``tc_reset_reads_outstanding`` (top), ``tc_stray_fabric_response``
       (bank)
   * - DR-10
     - A dropped or invalidated prefetch never gives back its place in the
       stream's allowance, and the stream slowly stops prefetching.
     - Medium
     - The count of blocks ahead drops on each ending (consumed, discarded,
       invalidated, dropped).
     - ``tc_stream_allowance`` (top) and an assertion on the count
   * - DR-11
     - A one-port SVB RAM spends two write and two read cycles per served
       block, halving the streaming rate, and a fill beat during a hit read
       has no port.
     - High
     - The SVB data store has one read and one write port.
     - ``tc_svb_full_rate`` (top)
   * - DR-12
     - Fetches that hit a block whose prefetch is still queued are sent to
       the bank as demand, doubling bank and lane traffic.
     - High
     - The fetch claims the entry and waits, and the port promotes the
       queued prefetch to demand priority.
     - ``tc_late_prefetch_claim`` (top), duplicate reads expected zero
   * - DR-13
     - Fetch data, SVB fills, log data and drops on one lane per core exceed
       a beat per cycle, and demand data waits past 20 cycles.
     - High
     - A separate prefetch lane carries fills, drops and log data.
     - ``tc_loaded_latency`` (top)
   * - DR-14
     - An index update per logged miss on a one-port tag RAM needs about 2.5
       tag slots per fetch miss, aged requests then pre-empt demand and the
       loaded latency target is missed.
     - High
     - A tag RAM with one read and one write port, one tag operation per
       cycle with data operations every second cycle, and aged requests
       joining the demand round robin.
     - ``tc_loaded_latency`` (top), with the index update drop count
   * - DR-15
     - Sixteen writeback lines held about 54 cycles each allow 8.5 GB/s, so a
       copy loop with modified victims runs at 60% of the fabric rate.
     - Medium
     - 32 writeback lines.
     - ``tc_writeback_throughput`` (top)
   * - SR-1
     - A core re-reads a line whose modified data waits in the writeback
       buffer with its tag already invalid, and a new fabric read overtakes
       the WriteBack and returns stale memory.
     - High
     - The MSHR owns its writeback until the fabric completes it, and its
       line match covers the victim line, so the read waits.
     - ``tc_reread_writeback_buffer`` (bank), message protocol model
   * - SR-2
     - A delayed WriteBack of X reaches the home after another cluster has
       taken X through a SnoopUnique, stored to it and written it back, and
       overwrites memory with stale data.
     - High
     - A SnoopUnique turns a WriteBack not yet sent into an Evict. A WriteBack
       already sent completes at the home without writing memory, because
       the block is no longer the owner.
     - ``tc_stale_writeback_after_snoop`` (bank), message protocol model
   * - SR-3
     - A fabric maintenance request is outstanding with nothing holding the
       line. Holding a tracker deadlocks against an external snoop, while
       releasing it lets a late MakeInvalid undo a later ReadUnique.
     - High
     - The request is held in a CMO MSHR with a transaction of its own. Core
       requests to the line wait for it, and external snoops are answered
       from the present state without waiting.
     - ``tc_cmo_outstanding_snoop`` (bank), message protocol model
   * - SR-4
     - Endings of blocks issued by a stream's previous occupant change the
       count of blocks ahead of the stream that replaced it.
     - Medium
     - Each stream has a generation number that increments on replacement,
       and the count is cleared then. Endings and log data of another
       generation do not touch the stream.
     - ``tc_stream_replacement_generation`` (top)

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
* Streams carry a two-bit generation number, and prefetch and log read IDs
  carry it with the SVB entry or stream.
* The hazard match is made in T2 against registered state that already holds
  the allocation of the operation one cycle ahead.
* A correctable tag error is handled in place by a one-cycle stall and is
  never replayed through arbitration.
* An aged low-queue head joins the demand round robin and does not pre-empt
  demand.
* External snoops have a separate queue and a reserved tracker in each bank and
  never wait for an MSHR.
