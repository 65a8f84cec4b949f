Test plan
=========

The block is verified against *Interface* at two levels. A bank testbench
drives one ``pb_bank`` through the bank boundary given in *Microarchitecture*,
and a top-level testbench drives ``pb_l2_top`` through its ports with models
of the cores, the fabric and memory, and software on the APB. Both compare the
block with one transaction-level reference model, written from the
specification without reading the RTL. Where the two disagree, the
specification decides which is fixed. The common cells have unit tests of
their own, and the coherence protocol is model-checked as described in
*Protocol models*.

Each test is self-checking, prints its progress, and ends with
``PASS <name>`` or ``FAIL <name>: <reason>``. Tests are listed in the
``tests.txt`` of their area with a fixed seed, and ``make test`` runs each in
both simulators with assertions on. RAM macro models start from random contents
chosen by the seed, so no test relies on initial values. A test that fails
when it is first written stays in the list, marked as a known issue, and is
recorded in *Known issues*.

Status
------

Only common-cell unit tests are in the repository today, and their results
come from ``make test``, not from this plan. Everything else in this plan is
planned and not written yet, and no measurement has been made.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Checks
     - Status
   * - ``tb_pb_fifo``
     - FIFO against a queue model, any depth
     - In the repository
   * - ``tb_pb_rr_arb``
     - Round-robin grant, one-hot, fairness within N grants
     - In the repository
   * - ``tb_pb_lru``
     - True LRU against a reference list, eligibility mask
     - In the repository
   * - ``tb_pb_secded``
     - Every single-bit error, random double-bit errors, poison round trip
     - In the repository
   * - ``tb_pb_ram``
     - RAM wrappers of each shape the design uses against an associative
       model, same-address read and write
     - Planned, not written yet
   * - Bank testbench
     - Directed and random tests below
     - Planned, not written yet
   * - Top-level testbench
     - Directed and random tests below, measured targets
     - Planned, not written yet

Testbenches
-----------

Bank testbench
~~~~~~~~~~~~~~

The bank testbench plays the core ports, the crossbar, the writeback buffer,
the fabric interface, the maintenance engine and the registers around one bank.
It drives the fetch, data and low queues of all cores, index updates,
promotions, walker operations and the fabric inputs, and it takes the lanes
with random backpressure. It reaches the RAM models to inject single-bit,
double-bit and stuck-bit errors. This is the place for pipeline hazards, MSHR
and tracker limits, tag errors and the writeback rules, because the inputs can
be timed to the cycle.

Top-level testbench
~~~~~~~~~~~~~~~~~~~

The top-level testbench connects these models to ``pb_l2_top``:

* Four core models. Each replays a fetch-line trace through a 64 KiB two-way
  L1-I with 64-byte lines and a next-line prefetcher that runs two lines ahead,
  the L1-I of the study in "Temporal Instruction Fetch Streaming", section
  4.1. It reports retired misses with the ``streamed`` flag as hit bit. A
  MESI L1-D issues loads, stores, WriteBacks and Cbo operations, including
  stores into code lines. Each core keeps credit counters, a four-entry snoop
  buffer, and answers snoops without waiting for its requests.
* A fabric and memory model. It acts as the home, keeps memory, records what
  the block holds, and keeps the home rules of *Interface*. It answers with
  random latency, drives random ready on all channels, and plays other
  clusters by sending SnoopShared and SnoopUnique for lines the block may
  hold. Directed tests can make it send stray read data or completions.
* An APB driver that programs the configuration, reads the counters and the
  error log, and starts maintenance commands.

Reference model
~~~~~~~~~~~~~~~

The reference model works at the level of transactions. It keeps the memory
image, in which each store and each write by another cluster creates a new
version of a line, and checks that each fetch and load returns the
current coherent version. It tracks what each core may hold and checks the
grants (one L1-D in E or M at most, and E only when no other copy exists in
the cluster, instruction side included). It follows the logs, the index
pointers and the stream rules of *Interface* to predict which lines each
stream may prefetch, and it flags a response with ``streamed`` set for a line
that no stream of that core could have prefetched.

The model classes each retired miss as non-repetitive, new, head or
opportunity, following "Temporal Instruction Fetch Streaming", section 4.2. A
miss is repetitive when its pair with the miss before or after it occurs more
than once in the core's miss sequence. A repetitive miss is opportunity when
its pair with the miss before it has occurred earlier, head when only its pair
with the miss after it has occurred earlier, and new otherwise. This is a
pairwise approximation of the grammar analysis in the study, and the measured
results say so.

Three invariants are checked in each test:

* every fetch returns the current coherent value
* every streamed block ends once, as consumed, discarded, invalidated or
  dropped, which is checked at quiescence as ``PREFETCH_ISSUED`` = consumed +
  discarded + invalidated + dropped on the counters of each core
* prefetch never starves demand, which is checked by the aging assertion in
  each bank and by the loaded latency measurement

Directed tests
--------------

The directed tests below are planned and not written yet. A test named by a
design review row covers the failing case of that row in *Design review*. The
counterexamples of the protocol models become directed tests under the names
given in *Protocol models* and are part of this plan. DR-13 and DR-14 are
covered by ``tc_loaded_latency`` under measured targets.

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Test
     - Bench
     - Case
   * - ``tc_same_line_back_to_back``
     - bank, top
     - DR-1. Same-line pairs in consecutive cycles: write then prefetch, miss
       then miss, write then fetch
   * - ``tc_svb_hit_vs_invalidate``
     - top
     - DR-2. SVB hit with an InvalidateI of the same line in each cycle before
       the first beat
   * - ``tc_victim_under_snoop``
     - bank
     - DR-3. External snoop on an owned line and a same-set miss that would
       pick it
   * - ``tc_claimed_entry_accounting``
     - top
     - DR-4. Fetches claiming pending entries, stores killing claimed ones,
       block endings counted once
   * - ``tc_log_read_behind_writer``
     - top
     - DR-5. A stream following a share one line behind its writer, and a
       wrapped share
   * - ``tc_svb_poison``
     - top
     - DR-6. A poisoned line streamed into the SVB and fetched
   * - ``tc_stuck_tag_bit``
     - bank
     - DR-7. Stuck correctable tag bit under traffic to its set, hard error
       reported, no livelock
   * - ``tc_log_grow_masked_core``
     - top
     - DR-8. Log way grown under traffic with a core masked to that way only
   * - ``tc_reset_reads_outstanding``
     - top
     - DR-9. Reset with fabric reads outstanding
   * - ``tc_stray_fabric_response``
     - bank
     - DR-9. Read data and completions for IDs with no live MSHR
   * - ``tc_stream_allowance``
     - top
     - DR-10. Drops and invalidations of streamed blocks, count of blocks ahead
       returns to zero
   * - ``tc_svb_full_rate``
     - top
     - DR-11. SVB hits at the pin rate with fills arriving
   * - ``tc_late_prefetch_claim``
     - top
     - DR-12. Streaming at full rate, duplicate reads of one line counted
       (expected zero)
   * - ``tc_writeback_throughput``
     - top
     - DR-15. Copy loop with modified victims, fabric utilization reported
   * - ``tc_reread_writeback_buffer``
     - bank
     - SR-1. Re-read of a line whose WriteBack is outstanding
   * - ``tc_stale_writeback_after_snoop``
     - bank
     - SR-2. SnoopUnique against a WriteBack not yet sent and already sent
   * - ``tc_cmo_outstanding_snoop``
     - bank
     - SR-3. External snoops and core requests while a maintenance request is
       outstanding, for each Cbo operation
   * - ``tc_stream_replacement_generation``
     - top
     - SR-4. Stream replaced while its blocks and log read are in flight
   * - ``tc_store_to_svb_line``
     - top
     - Store to a line held valid in an SVB, and to one whose prefetch is
       pending or claimed
   * - ``tc_snoop_to_svb_line``
     - top
     - External SnoopUnique to a line held in an SVB or in mid-prefetch
   * - ``tc_stale_pointer_overwritten``
     - top
     - Pointer into a log line overwritten by a later lap, stream ends and is
       counted
   * - ``tc_stale_pointer_resized``
     - top
     - Pointer into a log way removed by a shrink, stream ends and is counted
   * - ``tc_log_double_bit``
     - top
     - Double-bit error in a log line, stream ends silently, nothing poisoned
       reaches a core
   * - ``tc_demand_meets_prefetch_mshr``
     - bank, top
     - Demand miss joining a prefetch MSHR before and after its request is
       sent, one fabric read
   * - ``tc_reset_streams_active``
     - top
     - Reset with streams, claims and log writes in flight, no pointer
       survives
   * - ``tc_reset_alone``
     - bank, top
     - Reset pulses of one and several cycles with no traffic. Outputs low,
       credits only after the walk
   * - ``tc_reset_mid_traffic``
     - bank, top
     - Reset at random cycles under mixed traffic, the models reset with the
       block
   * - ``tc_first_cycle_access``
     - bank, top
     - A request in the first cycle it is allowed after each reset, on each
       channel
   * - ``tc_fetch_vs_store``
     - top
     - Fetch and ReadUnique of one line from two cores in each relative
       timing
   * - ``tc_data_ops``
     - bank, top
     - Each data operation and its answer, grant rules, Upgrade from a former
       sharer, WriteBack from a former owner
   * - ``tc_cbo_ops``
     - bank, top
     - CboClean, CboFlush and CboInval on lines in each state
   * - ``tc_ext_snoop_states``
     - bank
     - SnoopShared and SnoopUnique against each line state of the snoop table,
       and against an outstanding read
   * - ``tc_log_shrink_under_traffic``
     - top
     - Log way removed with log reads and writes in flight
   * - ``tc_flush_all``
     - top
     - Set/way flush under traffic, each modified line written back once
   * - ``tc_aging``
     - bank
     - Low queue starved by demand, head served after joining the demand round
       robin
   * - ``tc_index_drop``
     - bank, top
     - Full index update queues and retire reports beyond the log writer's
       buffers, drops counted
   * - ``tc_tag_errors``
     - bank
     - Single and double-bit tag errors, records and interrupt
   * - ``tc_data_errors``
     - bank, top
     - Single and double-bit data errors and poisoned fills, poison on each
       response path
   * - ``tc_config_errors``
     - top
     - Empty way mask and oversized log share
   * - ``tc_registers``
     - top
     - Register map, reset values, unmapped addresses answered with PSLVERR

Random tests
------------

Random tests run on fixed seeds, with random fabric latency and readiness,
random error injection where noted, and assertions on. Each is listed in its
``tests.txt`` on seeds 1, 2 and 3.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Test
     - Bench
     - Traffic
   * - ``rt_bank_mixed``
     - bank
     - All request classes of all cores on a few sets, walker and external
       snoops, random lane backpressure
   * - ``rt_top_coherence``
     - top
     - Fetches, loads, stores and Cbo operations from four cores on a small
       pool of lines, with external snoops
   * - ``rt_top_streaming``
     - top
     - Generated call-graph traces with stores into code lines, streaming
       and logging enabled
   * - ``rt_top_errors``
     - top
     - Mixed traffic with tag, data and log errors injected
   * - ``rt_top_reset``
     - top
     - Mixed traffic with resets at random cycles

Traces come from two sources: a generator of call graphs with hammocks, and
RISC-V programs built with ``gcc-riscv64-unknown-elf`` and run in an
instruction-set simulator that logs committed instructions. Generated traces
are made at test time from a seed, and any trace kept as a test input is
committed in ``dv/cases/`` with the generator that made it.

Measured targets
----------------

.. list-table::
   :header-rows: 1
   :widths: 18 26 40 16

   * - Target
     - Figure
     - Measurement
     - Test
   * - Unloaded latency
     - First fetch beat 4 cycles after the request on an SVB hit, at most 14
       on an L2 hit
     - One core, idle block. Cycles from the request's valid cycle to the
       first beat's valid cycle, for lines placed in the SVB by a stream and
       lines resident in the L2
     - ``tc_unloaded_latency``
   * - Loaded latency
     - 99th-percentile demand fetch hit latency at most 20 cycles
     - Four cores fetching and streaming at full rate with data traffic. Each
       demand fetch answered without a fabric read is timed from request to
       first beat after warm-up, and the 99th percentile is reported
     - ``tc_loaded_latency``
   * - Coverage
     - SVB serves at least 80% of opportunity misses, discards under 30% of
       fetch misses
     - Recurring-stream traces. Opportunity misses answered with
       ``streamed`` set over all opportunity misses, and ``BLOCK_DISCARDED``
       over demand fetch requests
     - ``tc_stream_coverage``
   * - Traffic
     - Log reads and writes under 25% of fetch traffic
     - ``LOG_READ`` plus ``LOG_WRITE`` over fetch requests at the core ports,
       counted in lines, on the coverage traces
     - ``tc_stream_coverage``

Prefetch aging is checked alongside the loaded latency. Each bank asserts that
a low or walker queue head joins the demand round robin once it has waited 64
cycles, and the test reports the longest wait of any head. Counters read
through the APB are cross-checked against the counts of the testbench where the
ports show the same events. A target that is missed stays as it is and is
listed in *Known issues*.

Cover points
------------

The cover points are written as SystemVerilog cover properties and
covergroups, and the coverage run reports each one:

* each SVB entry transition and each kind of block ending
* each stream state transition, and each reason a stream ends (entry
  mismatch, ``log_bad``, core number, lap bit, line not readable, no share)
* an ending or log data of an old generation
* a promotion that finds its prefetch in a low queue, in an MSHR, and already
  answered
* an MSHR with four waiters and a fifth request waiting, eight MSHRs live,
  four prefetch and two maintenance MSHRs live, a prefetch dropped at the
  limit
* no eligible victim, the empty-mask fallback, a victim with a modified L1-D
  copy
* all trackers busy, the reserved tracker waiting on a core tracker of the
  same line, a core answering InvalidateI and an L1-D snoop of one operation
* each external snoop row of the snoop table in *Interface*, including the
  cancel of an unsent WriteBack
* each Cbo operation with the line in each state and with an external snoop
  during the maintenance request
* a correctable tag error stall, a hard tag error, a double-bit tag error,
  data errors in each beat and granule, a poisoned fill, a log line error
* an aged head joining the demand round robin, and a demand head waiting on
  class 1
* each lane full, snoop credits at zero, the ordered output queue full, the
  writeback buffer full
* index updates dropped in the log writer and in the bank, retire reports
  dropped
* a log write wrapping its share, the lap bit toggling, a log grow retry, a
  shrink with log operations in flight
* a stray read and a stray completion
* reset in each stream state, during the walk, and a request in the first
  allowed cycle

Later checks
------------

When all units run at the top level, CI adds line and branch coverage with a
90% goal and the cover points above, formal proofs at small sizes (ordering on
the lanes, a single L1-D owner, nothing lost or duplicated in the MSHRs,
trackers and SVB, and progress within the aging bound, each also written as a
concurrent assertion), and 30 one-line RTL mutants, each caught by a named
test. None of these runs yet.
