Test plan
=========

The block is verified against *Interface* at two levels. A bank testbench
drives one ``pb_bank`` through the bank boundary given in *Microarchitecture*,
and a top-level testbench drives ``pb_l2_top`` through its ports with models
of the cores, the fabric and memory, and software on the APB. Each compares
the block with a transaction-level reference model of its own, written from
the specification. Where a model and the block disagree, the specification
decides which is fixed. The common cells and each unit of the bank, the core
port, the crossbar, the fabric interface, the registers and the maintenance
engine have unit tests of their own, and the coherence protocol is
model-checked as described in *Protocol models*.

Running the tests
-----------------

Each test is self-checking, prints its progress, and ends with
``PASS <name>`` or ``FAIL <name>: <reason>``. The tests of each area are
listed in its ``tests.txt`` (``dv/<area>/tests.txt``, and
``dv/bank/unit/tests.txt`` for the unit tests of the bank), one a line with
the test name, the top module, the file list and the seed. A line that ends
with ``known-issue`` marks a test that is run and reported but not counted,
and every such test is listed in *Known issues*. A test that fails when it is
first written stays in its list with that mark.

``make test`` runs ``dv/run_tests.py`` on every list. The runner builds each
top and file list once per simulator and runs each test on it with assertions
on, in Verilator 5.052 and in the second simulator given in the tools folder.
Every unit test runs in both simulators. Of the top-level tests, those that
measure the unloaded latencies, reset the block or run the random mix run in
both, and the others, the streaming and loaded-latency target tests among
them, are marked ``regress`` in ``dv/top/tests.txt`` and run in Verilator
alone, whose instrumented model also gives their coverage. ``make regress`` runs
every listed test in both simulators, and a release passes it. The runner
passes ``+pb_test=<name>`` and ``+pb_ram_seed=<seed>`` to both simulators, so
one testbench top serves all the tests of the bank and all those of the top
level. The seed drives the stimulus and the start contents of the RAM models,
and in Verilator every variable starts from a random value drawn from it, so
no test relies on initial values. A test passes in a simulator when the
simulator exits with 0 and the log holds its ``PASS`` line and no failure
line. A test that takes more than 1200 s of processor time, or four times that on
the clock, fails. A run of the bank or stream testbench, or of the second
simulator, ends at its 200th error. Set ``TESTS``
to run some tests only, each in both simulators, and ``JOBS`` to change how
many run at once.

The top-level tests run on the full top or on the two-bank build of the same
RTL (``dv/top/tb_pb_l2_small.f``), as their lines say. A test runs on the
two-bank build when it measures no target and passes there unchanged, because
its lines, sets and log shares do not depend on the full geometry. There the
same traffic meets two banks instead of eight, which is a heavier load on each
bank, and each Verilator cycle costs about a quarter of the full top's. The
target tests, the tests whose lines are laid out for eight banks of 512 sets
(the conflict-set and log share tests of streaming, the error counters, the
exact MSHR count) and one test each of the random mix and of reset stay on the
full top.

Status
------

The table gives the state of each test list. "Passes" means every test of the
list passed at its listed seed in the simulators that ``make test`` runs it in.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - List
     - Tests
     - Status
   * - ``dv/common/tests.txt``
     - ``tb_pb_fifo``, ``tb_pb_rr_arb``, ``tb_pb_lru``, ``tb_pb_secded``,
       ``tb_pb_ram``
     - Passes
   * - ``dv/regs/tests.txt``
     - ``regs_full``, ``regs_small``
     - Passes
   * - ``dv/maint/tests.txt``
     - ``maint_full``, ``maint_small``
     - Passes
   * - ``dv/fabric/tests.txt``
     - ``tb_pb_fabric_if`` on two seeds and on the reduced build
     - Passes
   * - ``dv/port/tests.txt``
     - ``tb_pb_core_port`` and ``tb_pb_xbar``, each on two seeds and on the
       reduced build
     - Passes
   * - ``dv/bank/unit/tests.txt``
     - ``tb_pb_bank_arb``, ``tb_pb_tag_pipe``, ``tb_pb_bank_lanes``,
       ``tb_pb_data_pipe``, ``tb_pb_mshr``, ``tb_pb_coh`` and their extra
       seeds
     - Passes
   * - ``dv/bank/tests.txt``
     - Directed and random tests of the bank testbench, listed below
     - Passes
   * - ``dv/stream/tests.txt``
     - Directed and random tests of the stream testbench, listed below, and
       ``tb_pb_low_arb`` on two seeds
     - Passes
   * - ``dv/top/tests.txt``
     - Tests of the top-level testbench, listed below
     - Every test passes under ``make test`` in the CI run of commit
       ``f3e6612``, the unmarked lines in both simulators, except the 2 tests
       marked ``known-issue``, which *Known issues* lists with their reasons.
       The tests marked ``regress`` last ran in the second simulator one by
       one on their own branches, not together under ``make regress``

Tests named in this plan but in no list are planned and not written yet.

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

Stream testbench
~~~~~~~~~~~~~~~~

The stream testbench connects the SVB and the stream engine of one core. It
plays the core port, which looks up, claims and kills lines and takes the
answers with random backpressure, and the bank side, which answers log reads
and prefetches with random latency, drops and poison. A log model holds the
shares, windows and log lines of all four cores, and a test can mark a line
bad or change its core number or lap bit. A reference model of the pair is
stepped every cycle and checks the outputs, and at the end of each test it
compares the event counts of the pair with its own.

Top-level testbench
~~~~~~~~~~~~~~~~~~~

The top-level testbench connects these models to ``pb_l2_top``:

* Four core models. Each replays a fetch-line trace through a 64 KiB two-way
  L1-I with 64-byte lines and a next-line prefetcher that runs two lines ahead,
  the L1-I of the study in "Temporal Instruction Fetch Streaming", section
  4.1. The L1-I picks the victim of each fetch when it sends the request,
  the least recently used line of the set that has no fetch of its own
  outstanding, names it in the request and drops it at once, so an install
  never evicts. A fetch whose set has every way kept for a fetch still
  outstanding waits. A directed test can have the L1-I give up a line
  without naming it, which leaves the bank in the state of a dropped notice.
  It reports retired misses with the ``streamed`` flag as hit bit. A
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

Fetch traffic is the number of fetch requests that the cores send to the
block, demand and next-line alike, each counted as one line whether the SVB or
a bank answers it. It equals the ``FETCH`` counters, which the tests check
against the requests the core models sent. Fetch misses are the demand fetch
requests, one for each L1-I miss that no next-line fetch in flight covers, and
each is reported when it retires. The traffic target divides ``LOG_READ`` plus
``LOG_WRITE`` by fetch traffic, and the discard target divides
``BLOCK_DISCARDED`` by fetch misses, both summed over the four cores.

Reference models
~~~~~~~~~~~~~~~~

The bank testbench has a reference model of one bank. It keeps the coherent
memory image, the log lines whose writes were acknowledged, the index pointers
and the poison known for each line, checks each returned line and grant,
checks that every snoop the bank sends is needed, and fails a request that
waits past a bound.

The reference model of the top-level testbench works at the level of
transactions. It keeps the memory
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

Four invariants are checked in each test:

* every fetch returns the current coherent value
* every L1-I copy in a core model is covered by the core's L1-I or SVB bit.
  The ports show this through the InvalidateI snoops: the reference model
  fails when a core is granted E or M while another core's L1-I holds the
  line, and every L1-I hit is checked against the memory image, so a missing
  InvalidateI fails the test either way. The core checker asserts that a
  victim lies in the bank of its fetched line and is not that line, and the
  bank monitors check every victim that reaches a bank, in a fetch or a
  notice-only transfer, against that bank
* every streamed block ends once, as consumed, discarded, invalidated or
  dropped, or the prefetch is skipped. This is checked at quiescence on the
  counters: each core's ``PREFETCH_ISSUED`` equals consumed + discarded +
  invalidated + dropped when the banks counted no skip. Otherwise each core's
  issues are at least its endings, and the issues of all cores are at most
  their endings plus the banks' ``PREFETCH_SKIP``, because a skip of a killed
  entry ends as the kill and one that meets a claim as a drop
* prefetch never starves demand, which is checked by the aging assertion in
  each bank and by the loaded latency measurement

Stream model
~~~~~~~~~~~~

The stream side of the top-level model keeps its own copy of each core's log
and of the index. Each retire report of a logging core is appended to the
core's log, which is placed in the share as *Interface*, section Logs, gives
it, and it records an index update for the reported line with its log line
and slot. A change of the share, a stop of logging by ``LOG_EN`` or by the
configuration check, and a reset each start a new log for the core, because
the writer restarts at the share's first line. A log line is readable from
the report that fills it until the report that starts packing it again one
lap later.

When a demand fetch misses the SVB and is answered without a fabric read, the
model takes the updates of that line sent since its last fabric read as the
pointers the tag may hold. Each pointer is looked up in the share that holds
it, and a stream is followed only if the entry there is readable, equals the
miss address and lies in no line with an injected error. The model then
issues what the engine must issue: the entries that follow in log order, at
most ``BLOCKS_AHEAD`` blocks not yet ended, skipping a line it already holds
for that core's SVB or that is among the last 16 lines the core model sent,
and pausing after an entry whose hit bit is clear until
that block is consumed. It crosses into the next log line only if that line
was readable when four entries of the current one remained. A streamed answer
ends a block as consumed, and an InvalidateI at the core's pins ends it as
invalidated. With 32 blocks held, a new block discards the least recently
used one that is neither pending nor claimed. The model takes a block as
pending while a fabric read of its line is outstanding, and for 40 cycles
after its issue and after that read's last beat, and as claimed while the core
has a fetch of its line out. When every block is pending or claimed, the
stream waits with its entry held, and it places the entry once a block is
surely valid, or skips it if the core has fetched the line meanwhile.
A new stream replaces one that the model takes as paused or ended before one
still streaming, and the least recently active one among those. Streaming
disabled for a core holds its streams, which go on from where they were once
it is enabled again.

The model predicts the skip from what the pins show of the core's L1-I bit.
The bit is surely set for a line the core model holds from an answer without
``streamed``, since the bank set it with that fetch, and the model then skips
the entry as used without a pause and issues no block. The bit is open for a
line with a fetch outstanding, a line held from an SVB answer (its bit waits
for the index update), and a line given up as a victim in the last 64 cycles
plus the prefetch settle time, or at any time in a loaded test or after a
victim given up without a name, since its notice may wait or drop. An open
entry is skipped by the model too, and its stream is no longer strict.

Because the index may drop updates, the prefetch lane may drop prefetches and
the model sees the block only at the pins, the checks use this tolerance:

* A streamed answer for a line is accepted when the line lies in the log of
  some stream the model followed for that core, after the entry at its
  pointer and no further than the entries the stream has taken, plus
  ``BLOCKS_AHEAD``, plus eight, plus the number of blocks the stream has had
  consumed. Any other streamed answer fails the test, and so does one while
  the core has never had a stream. A fabric read with ``prefetch`` set must
  fall in such a window of some core, and needs memory fills enabled.
* A streamed answer that such a window explains also counts as consumed on
  that stream, because the engine may follow a stream further than the model
  does.
* A predicted block counts as never issued only when its stream is strict: its
  pointer is the newest candidate, sent at least 64 cycles before the fetch
  and at least as long after the candidate before it, the log line it points
  into was filled at least 64 cycles before, and the stream has crossed no
  log line that filled within 64 cycles of being needed and has had no block
  discarded. The next log line must also have been readable for 64 cycles
  when four entries of the current line remained, because a stream whose
  next line is not readable ends there and never issues those entries. A
  stream held while streaming was disabled is no longer strict. When the
  counters show dropped index updates, only streams whose pointer was the
  sole candidate are judged.
* A replaced stream withdraws the requests it still holds, and the model
  cannot see how long the log read and the SVB entry took. A block that the
  model issued within 128 cycles before its stream was replaced is therefore
  not strict. When another stream of the core was last active within 32
  cycles of the one the model replaces, the engine may have replaced that one
  instead, and that stream and its recent blocks are not strict either.
* A block that may still be pending can be the engine's choice of victim or
  not, so when the model discards a block, every block older than it that is
  not surely pending or claimed is no longer strict, nor are their streams.
  When only such blocks are left, the model discards the oldest of them and
  the new block's stream is no longer strict, because the engine may wait
  instead. When two or more streams of a core wait for an entry, the engine
  serves them in turn, and the streams are no longer strict.
* The model keeps the blocks of every candidate stream, so its copy of the
  SVB can discard a block that the SVB still holds. A stream paused on such a
  block resumes when the core is answered that line streamed.
* A strict block fails the test when a fetch of its line, sent 40 cycles or
  more after the model issued the block, is answered without ``streamed``,
  unless the core saw an InvalidateI for the line, the line was written, an
  L1-D was granted it in E or M, or it was read from the fabric, between 64
  cycles before the issue and the fetch. These are judged at the end of the
  test, after the last invalidation has arrived. A victim of the line given
  up by the core from 280 cycles before the issue up to the fetch also
  excuses it, and any victim of the line before the fetch does when the
  banks counted a dropped notice, because the bank then skips the
  prefetch. A fetch sent less than 40
  cycles after the issue overtook the prefetch, and the model ends the block
  without a pause on it, because the engine skips a line among the core's
  recent fetches.
* The model crosses into the next log line when that line filled no later
  than 128 cycles after the model asked for it, because the engine asks later
  when its requests wait.
* Under load (``rt_top_streaming``, ``tc_loaded_latency`` and the workload
  tests) a log read or prefetch can wait behind a full low queue whose every
  head ages for ``AGING_LIMIT`` cycles, so the 40, 128 and 32-cycle windows
  above and the settling of the newest pointer all become
  ``LOW_QUEUE_DEPTH`` x (``AGING_LIMIT`` + 6) = 280 cycles, where six is the
  number of cycles from a pick in A to the decision in T3.
* At the end of each streaming test, the whole cache is flushed, which ends
  every streamed block, and the counters of each core are read until
  ``PREFETCH_ISSUED`` equals the sum of ``BLOCK_CONSUMED``,
  ``BLOCK_DISCARDED``, ``BLOCK_INVALIDATED`` and ``BLOCK_DROPPED`` (with the
  bound above when the banks counted skips), for at most 20 reads 2,000
  cycles apart. ``BLOCK_CONSUMED`` must equal the
  streamed answers at the pins, which lie between ``SVB_HIT`` and ``SVB_HIT``
  plus ``SVB_CLAIM_HIT``.

Every streamed answer is also checked against the memory image like any
other fetch, so a block that went stale in the SVB fails the value check.

Directed tests
--------------

A test named by a design review row covers the failing case of that row in
*Design review*. The counterexamples of the protocol models are directed tests
of the bank testbench, and a case that needs both testbenches has a bank test
whose name ends in ``_bank``. DR-13 is covered by ``tc_loaded_latency``
under measured targets, and DR-14 by that test and ``tc_index_drop``.

.. list-table::
   :header-rows: 1
   :widths: 32 8 42 18

   * - Test
     - Bench
     - Case
     - Status
   * - ``tc_bank_hit_latency``
     - bank
     - L2 hits from one core and from four at once, cycles from the fetch
       queue to beat 0 on the lane, one fill event per fill
     - Passes
   * - ``tc_same_line_back_to_back_bank``, ``tc_same_line_back_to_back``
     - bank, top
     - DR-1. Same-line pairs a few cycles apart: write then prefetch, miss
       then miss, write then fetch
     - Both pass
   * - ``tc_same_line_after_fill``
     - top
     - A store right behind a shared fill of the same line while the fabric
       holds off CompAcks, one fabric transaction per line
     - Passes
   * - ``tc_miss_miss_same_line``
     - bank
     - DR-1 model case. Two ReadShared misses of one line a cycle apart
     - Passes
   * - ``tc_write_prefetch_same_line``
     - bank
     - DR-1 model case. A ReadUnique and another core's prefetch a cycle apart
     - Passes
   * - ``tc_fetch_read_same_line``
     - bank
     - PM-1. The owner's fetch and another core's ReadShared a cycle apart
     - Passes
   * - ``tc_replay_miss_same_line``
     - bank
     - A ReadUnique that joined a ReadShared miss misses again on the shared
       fill and takes a second MSHR of the line while fetches still wait to
       replay on the first. A CboClean and an external SnoopShared meet the
       first read. Each line is read from the fabric exactly twice
     - Passes
   * - ``tc_svb_hit_vs_invalidate``
     - top
     - DR-2. SVB hit with an InvalidateI of the same line in each cycle before
       the first beat
     - Passes
   * - ``tc_victim_under_snoop``
     - bank
     - DR-3. External snoop on an owned line and a same-set miss that would
       pick it
     - Passes
   * - ``tc_claimed_entry_accounting``
     - top
     - DR-4. One core streams close behind its stream while three others
       keep its bank busy, so that its fetches claim pending blocks. A line
       ahead is owned by another core, so that its prefetch is dropped after
       a claim, or is written during the pass. In every round the blocks
       counted as consumed equal the streamed answers, some claims end other
       than by data, and at the end every issued block has ended once
     - Passes
   * - ``tc_log_read_behind_writer``
     - top
     - DR-5. Core 0 streams from the pointers of core 1, which logs into a
       wrapped four-line share a few entries ahead of it. Streams end at
       lines not yet written, and no line of the overwritten lap reaches the
       SVB of core 0, which writes of those lines check through the
       InvalidateI snoops that core 0 must not get
     - Passes
   * - ``tc_svb_poison``
     - stream
     - DR-6. Streamed lines with poisoned granules, returned through hits and
       through claims of pending entries
     - Passes
   * - ``tc_stuck_tag_bit``
     - bank
     - DR-7. Stuck correctable tag bit under traffic to its set, hard error
       reported, no livelock
     - Passes
   * - ``tc_log_grow_bank``
     - bank
     - DR-8. A way made pending-log under traffic with a core masked to that
       way only, flushed, turned into a log way and never allocated again. The
       bank reports no ``ERR_WAY_MASK`` for the fallback misses
     - Passes
   * - ``tc_log_grow_masked_core``
     - top
     - DR-8. GROW_LOG under traffic while core 3, masked to the way being
       added, stores into the sets where core 0's share then moves into the
       new way. Every line reads its newest value afterwards, memory holds it
       after a flush, and no error other than ``WAY_MASK`` is reported
     - Passes
   * - ``tc_log_grow_live``
     - top
     - Logs grown from one way to two with GROW_LOG while every core logs and
       streams. ``LOG_STATUS.WAYS`` changes only when the command ends and
       ``PENDING`` reads 1 meanwhile. Each set filled with modified data in
       every allocatable way reads a line from the fabric again, and cores
       whose shares move into the new way write log lines and get streamed
       fetches
     - Passes
   * - ``tc_reset_reads_outstanding``
     - top
     - DR-9. Reset with fabric reads outstanding
     - Passes
   * - ``tc_stray_fabric_response``
     - bank
     - DR-9. Reset with reads outstanding, then read data and completions for
       IDs with no live MSHR
     - Passes
   * - ``tb_pb_mshr``, ``tb_pb_fabric_if``
     - unit, fabric
     - More stray reads than the stray CompAck queue holds, every beat 1 back
       to back. With the CompAck channel shut the stray hold rises, stops the
       read data before a CompAck is lost and stays high, and every CompAck
       leaves once and in order when the channel opens. Sixteen more follow
       with the channel open in 30 % of cycles. In the fabric interface the
       banks raise their holds in bursts under random traffic, and
       ``o_fab_din_ready`` stays low while any is high, so read data waits and
       reaches its bank once
     - Both pass
   * - ``tc_stream_allowance``
     - top
     - DR-10. The four blocks ahead of a stream are written by another core,
       and later six lines ahead are flushed out of the cluster so that their
       prefetches are dropped. The stream issues one block for each
       invalidated one, and the four blocks after the dropped ones are SVB
       hits
     - Passes
   * - ``tc_svb_full_rate``
     - top
     - DR-11. Sixteen blocks of four streams fetched back to back while the
       streams fill the next ones, twice. Every fetch is an SVB hit, and the
       k-th answer's first beat comes at most 4 + 2k cycles after the first
       fetch, with 2 cycles of slack
     - Passes
   * - ``tc_late_prefetch_claim``
     - top
     - DR-12. Lines ahead of a streaming core are only in memory and three
       other cores keep its bank busy, so that its fetches claim prefetches
       that are still queued. Claims are answered streamed, and each line is
       read from the fabric once in a pass (duplicate reads counted,
       expected zero)
     - Passes
   * - ``tc_writeback_throughput``
     - top
     - DR-15. Copy loop with modified victims, fabric utilization reported
     - Passes
   * - ``tc_reread_writeback_buffer``
     - bank
     - SR-1. Re-read of a line whose WriteBack or Evict is outstanding
     - Passes
   * - ``tc_victim_reread``
     - bank
     - SR-1 model case. A load of a modified victim before its WriteBack
       completes
     - Passes
   * - ``tc_stale_writeback_after_snoop``
     - bank
     - SR-2. SnoopUnique against a WriteBack not yet sent and already sent
     - Passes
   * - ``tc_late_writeback``
     - bank
     - SR-2 model case. The cluster's WriteBack reaches the home after
       another agent took the line
     - Passes
   * - ``tc_second_snoop_bank``, ``tc_second_snoop``
     - bank, top
     - A modified line whose WriteBack the owning core holds back is snooped
       twice, by fetches, loads, stores, Cbo operations and external snoops.
       The core gives its data to the first snoop only and answers the second
       without data. A core that stored to the line in between writes it
       back before the held WriteBack goes out, and the line then reads its
       newest value
     - Both pass
   * - ``tc_cmo_outstanding_snoop``
     - bank
     - SR-3. External snoops and core requests while a maintenance request is
       outstanding, for each Cbo operation
     - Passes
   * - ``tc_late_make_invalid``
     - bank
     - SR-3 model case. A ReadUnique right behind a CboInval of a line the L2
       does not hold
     - Passes
   * - ``tc_cmo_snoop_deadlock``
     - bank
     - SR-3 model case. An external snoop ordered at the home ahead of the
       cluster's CleanShared
     - Passes
   * - ``tc_stream_replacement_generation``
     - top
     - SR-4 and TR-5. Four new streams replace a stream that left four
       blocks valid in the SVB. Those blocks then end, two by another core's
       writes and two by fetches, and no prefetch is issued for them. The new
       streams still serve their own loops. Then a pass with streaming off
       logs loop 0 with clear hit bits, a stream from its head pauses on its
       first block, and the head of a sixth loop allocates one stream, which
       must replace the paused one. Its block is consumed with no prefetch
       issued for it, and each of the four streaming streams and the new one
       go on past the blocks they held
     - Passes
   * - ``tc_one_core``
     - top
     - One core, fetch and data traffic end to end
     - Passes
   * - ``tc_svb_store_held``
     - top
     - Another core's ReadUnique and Upgrade of lines held valid in an SVB.
       The SVB copies are invalidated and counted, the next fetches return
       the new values without ``streamed``, and untouched lines still stream
     - Passes
   * - ``tc_svb_snoop_held``
     - top
     - External SnoopUnique to a line held valid in an SVB, and a SnoopShared
       to another that stays in the SVB
     - Passes
   * - ``tc_prefetch_store_race``, ``tc_prefetch_snoop_race``
     - top
     - A store of another core, or an external write, to a line whose
       prefetch is in flight, at offsets of 0 to 46 cycles after the stream
       starts
     - Passes
   * - ``tc_stale_pointer_wrap``
     - top
     - Pointers into a four-line share that other lines have overwritten on
       a later lap. Every stream allocated on them ends by the entry check,
       no prefetch is issued, and only blocks that earlier streams left valid
       in the SVB are streamed. Then a twenty-line loop wraps the share again
       and again and must be streamed
     - Passes
   * - ``tc_stale_pointer_resize``
     - top
     - Logs shrunk, grown and disabled through the registers while four cores
       stream. A share left past the capacity is reported, the sets of its
       next log lines are filled with data that must stay intact, and the
       moved shares start afresh
     - Passes
   * - ``tc_log_double_error``
     - top
     - Double-bit errors in every written log line of a core. Streams reading
       them end, ``LOG_BAD`` and the ending are counted, ``LOG_DOUBLE`` is
       reported and no fetch is poisoned
     - Passes
   * - ``tc_demand_meets_prefetch_mshr_bank``
     - bank
     - Demand miss joining a prefetch MSHR before and after its request is
       sent, one fabric read
     - Passes
   * - ``tc_prefetch_promote``
     - top
     - The same through a stream prefetch with memory fills enabled and a
       slow fabric. Each line only memory held is read from the fabric once
       in a pass, some of these reads have ``prefetch`` set, and some of the
       lines are served by the stream. The core waits 60 cycles after each
       miss, because the stream pauses after every entry whose hit bit is
       clear until that block is used
     - Passes
   * - ``tc_stream_reset``
     - top
     - Reset with the streams of all four cores active, requests in the
       first allowed cycle. The loops go on with streaming off, and no stream
       is allocated and nothing is streamed until software brings streaming
       up again. After that streams are allocated, answers are streamed, and
       the counters, which the reset cleared, match the answers seen since
     - Passes
   * - ``tc_reset_alone_bank``, ``tc_reset_alone``
     - bank, top
     - Reset pulses of one and several cycles with no traffic. Outputs low,
       credits only after the walk
     - Both pass
   * - ``tc_reset_mid_traffic_bank``, ``tc_reset_mid_traffic``
     - bank, top
     - Reset at random cycles under mixed traffic, the models reset with the
       block
     - Both pass
   * - ``tc_first_cycle_access_bank``, ``tc_first_cycle_access``
     - bank, top
     - A request in the first cycle it is allowed after each reset, on each
       channel
     - Both pass
   * - ``tc_reset_cuts_transfers``
     - top
     - Fourteen resets, each with the pin falling in the middle of a transfer
       and every agent reset with it: an APB read and an APB write after
       their setup and after each access cycle, two snoop answers and a
       WriteBack after beat 0, fabric read data after beat 0 with its beats
       back to back and apart, a fabric snoop held without ready behind slow
       SnoopUniques and during the walk, and a completion held during the
       walk. No assertion fires, and after each reset an ID read in the first
       cycle, each core's first fetch and data request and their answers
       work, with ``ERR_COUNT`` at 0
     - Passes
   * - ``tc_port_snoop_cut``, ``regs_full``, ``regs_small``,
       ``tb_pb_fabric_if``
     - port, registers, fabric
     - The reset pin falls a cycle ahead of the registered reset, and the
       agent reset with it drops a transfer in the pin's first low cycle: a
       core's snoop answer after beat 0, an APB read in its first or second
       access cycle, and a snoop, a read beat and a completion that wait
       during the walk. No assertion fires, and the unit works normally after
       the reset
     - Passes
   * - ``tc_fetch_vs_store``
     - top
     - Fetch and ReadUnique of one line from two cores in each relative
       timing
     - Passes
   * - ``tc_data_ops_bank``, ``tc_data_ops``
     - bank, top
     - Each data operation and its answer, grant rules, Upgrade from a former
       sharer, WriteBack from a former owner
     - Both pass
   * - ``tc_shared_no_copy``
     - bank
     - ReadShared of a line that the fabric granted Shared and its holder
       dropped silently, by that core and by another, answered Shared. A line
       granted Unique and dropped is granted Unique again to its only former
       holder
     - Passes
   * - ``tc_cbo_ops_bank``, ``tc_cbo_ops``
     - bank, top
     - CboClean, CboFlush and CboInval on lines in each state, modified data
       discarded by CboInval
     - Both pass
   * - ``tc_cbo_race``
     - top
     - Four cores stream the trace with data traffic and Cbo operations.
       Each Cbo first meets a line in each of eight states and must make one
       maintenance request and write modified data only for CboClean and
       CboFlush. CboClean leaves the copies without an owner, and CboFlush
       and CboInval remove the line from the cluster. Then 144 rounds put a
       Cbo of one core, a store, a load and a fetch of the other three and an
       external read or write on one line within four cycles
     - Passes
   * - ``tc_ext_snoop_states``
     - bank
     - SnoopShared and SnoopUnique against each line state of the snoop table,
       and against an outstanding read
     - Passes
   * - ``tc_log_ops_bank``
     - bank
     - Log reads and writes with and without a log way, a full set that never
       takes the log way
     - Passes
   * - ``tc_log_shrink_live``
     - top
     - Logs shrunk from two ways to one while logs are written and read.
       Core 3 moves below the smaller capacity and core 2 stops logging, so
       its streams on pointers into the removed way end without a prefetch.
       The removed way then takes data, and cores 2 and 3 log and stream in
       new shares. Like every shrink of the log tests, the command is
       written in the cycle after a log writer sends a line, so that it meets
       log writes that wait for their acknowledgment
     - Passes
   * - ``tc_log_disable_live``
     - top
     - Logging and streaming turned off and both log ways removed under
       traffic. No stream, log entry or log write is counted and all sixteen
       ways hold data. After two grows and new shares every core logs and
       streams again
     - Passes
   * - ``tc_log_small_share``
     - top
     - Core 0 logs into a one-line share, then into a two-line share whose
       banks the other cores keep busy with hits. Every report is counted as
       logged or dropped, and the log lines written match the entries. In
       the one-line share at most a quarter of the reports is dropped, and
       streams end without a prefetch
     - Passes
   * - ``tc_retire_queue_full``
     - top
     - Core 0 sends 600 retire reports at one a cycle on idle banks, then
       4,000 while cores 1 to 3 keep both banks of the two-bank build busy
       with data requests to 96 lines. The log writes wait in the low
       queues, the writer's line buffers fill and reports are dropped.
       Every report must be counted as logged or dropped, some must be
       dropped on the busy banks, and the log lines written since reset must
       equal the logged reports divided by twelve. The Verilator run hits
       ``c_retire_dropped``
     - Passes in both simulators
   * - ``tc_log_share_to_one_line``
     - top
     - The share of a streaming core moved to one line elsewhere while its
       streams follow the old share, whose lines past the writer were never
       written and must not be streamed. No error may be reported
     - Passes
   * - ``tc_stream_share_bounds``
     - top
     - Streams started from pointers at the bounds of log shares and of the
       writers' windows, on the two-bank build. Each core logs lines that it
       holds in its L1-I, so the banks skip every prefetch and a stream walks
       its log to the first line it cannot read. In 34 starts the pointer
       lies in the first or last line of a share, in the last slot of a line
       or of the share, in the line being packed before and after the writer
       wraps, in the first line while the writer stands there with nothing
       packed, in lines the stream leaves through the wrap, on a stale entry
       of an earlier lap, in old lines after the share is lengthened and
       after it is moved up by one line, and in the shares of three cores
       that meet or overlap, where the lowest-numbered core's window decides.
       For each start the counters must show one stream, the ending, the log
       reads and the entries issued or skipped that the rules of the share
       lookup give, with every issued prefetch skipped by a bank. Once, the
       four lines after a wrap leave the core's L1-I and must be served from
       the SVB. In three rounds the other cores keep the bank of a log line
       that was never written since reset busy, and a stream starts a few
       cycles after the line fills. It may end at once, without a log read,
       or walk the line if the write is already acknowledged, and at least
       one round must meet the line unacknowledged. A second start on the
       line must then walk it, and no ``LOG_DOUBLE`` may be reported
     - Passes in both simulators
   * - ``tc_stream_share_capacity``
     - top
     - The same starts on the full build for shares that end at the capacity
       of two log ways (log line 8,191) and of one (4,095), both wrapped.
       After ``SHRINK_LOG`` the first share no longer fits, is reported once
       as ``LOG_SHARE`` and its pointers end at once, while streams in the
       second still walk through its wrap. After ``GROW_LOG`` the first
       share's writer starts afresh, and its old lines are not readable
       until it writes them again
     - Passes in both simulators
   * - ``tc_walk_flush_bank``
     - bank
     - Set flushes under traffic, every line of the set leaves the cluster
       once and modified ones are written back
     - Passes
   * - ``tc_walk_wb_live_bank``
     - bank
     - The writeback buffer holds the WriteBacks of two flushed lines of one
       set, one from the array and one from an L1-D owner, for 3,000 cycles
       after the last walker answer. ``o_walk_wb_live`` must be high while a
       pushed line is not completed and from the cycle after the last answer
       until the last completion, and low from the second cycle after it. A
       second set, holding a modified line and a line shared by a core, is
       then flushed with the buffer sending at once. Then a core limited to
       one way makes a modified line the victim of a miss while the fabric
       holds its WriteBack, and a set flush runs with ``i_wb_collect`` high:
       the level must stay high for 3,000 cycles and fall three cycles after
       that WriteBack completes, and a victim made after collection must
       never raise it
     - Passes
   * - ``maint_full``, ``maint_small``
     - unit
     - The bank models show a flushed line's write-back from the cycle after
       its answer for 1 to 3,000 cycles, in FLUSH_SET_WAY, FLUSH_ALL and
       GROW_LOG and across a reset. ``done`` and the raised ``log_ways`` must
       come after the last shown write-back has completed, and ``done``
       within 12 cycles of it. The models also hold demand write-backs that
       join the level only while ``o_wb_collect`` is high, whose cycles are
       checked exactly: one held from before FLUSH_SET_WAY and GROW_LOG and
       one started in the last collect cycle must delay ``done``, and one
       started after collection fell must not
     - Both pass
   * - ``tb_pb_mshr``
     - unit
     - ``o_walk_wb_live`` against the model's maintenance entries and
       collected write-backs in every cycle, high from the cycle after an
       allocation until the cycle after the completion that frees the entry.
       ``i_wb_collect`` is driven at random and in a directed case, in which
       a write-back live during collection shows until the second cycle after
       its completion and one allocated after collection never shows
     - Passes
   * - ``tc_flush_all``
     - top
     - Set/way flush of the whole cache after traffic, memory checked line
       by line
     - Passes
   * - ``tc_flush_range_streaming``
     - top
     - FLUSH_SET_WAY of every way of four sets that hold the newest log lines
       of core 0, while the cores stream and store. Lines left there in
       several states reach memory and leave the cluster, no log line is
       written back as data, and the next access of each reads the fabric.
       The streams go on over the flushed log lines. The sets of lines held
       in the SVBs are flushed as well, and each holder gets an InvalidateI.
       The held lines are taken from the SVB allocations and endings inside
       the L2, because the stream model leaves its blocks open while victim
       notices may drop
     - Passes
   * - ``tc_flush_all_streaming``
     - top
     - FLUSH_ALL while four cores stream and store with external snoops, then
       FLUSH_ALL for power-down once the cores stop. No L1 keeps a line, and
       memory holds every written line and the trace. A third FLUSH_ALL of
       the empty cache makes no fabric request, and the log ways stay
     - Passes
   * - ``tc_maint_busy``
     - top
     - Commands written under traffic while a FLUSH_ALL or a GROW_LOG runs
       are refused with PSLVERR and leave ``MAINT_CMD`` as it was. The grow
       then ends with ``PENDING`` seen, and every core logs and streams again
     - Passes
   * - ``tc_flush_done_after_writeback``
     - top
     - FLUSH_SET_WAY of a line modified in the L2 alone, first with the
       fabric's request ready held low for 3,000 cycles, then with its data
       out ready held. Two FLUSH_ALL commands over six modified and nine
       clean lines in several states, each ready held in turn from the
       request of a line sixteen sets before the end of the walk, and a
       GROW_LOG over three lines of way 15 with the request held. When
       ``MAINT_STATUS`` first reads ``DONE``, every WriteBack and Evict of the
       flushed lines must have been completed by the fabric, memory must hold
       every stored value and no L1 may keep a copy. Once the fabric is free
       each line must have left exactly once
     - Passes
   * - ``tc_maint_status_every_cycle``
     - top
     - ``MAINT_STATUS`` read back to back behind GROW_LOG, SHRINK_LOG,
       FLUSH_SET_WAY of an invalid entry and of a modified line, FLUSH_ALL,
       and FLUSH_SET_WAY of an entry with a double-bit tag error, with 0 to 3
       idle cycles between the write and the first read. Every read must show
       ``BUSY`` or ``DONE`` but not both, ``DONE`` must stay once read, and
       only the tag error may set ``ERROR``
     - Passes
   * - ``tc_flush_done_held_writeback``
     - top
     - Core 1, masked to one way, leaves a line modified in the L2 alone and
       then reads another line of the same set while the fabric holds
       ``i_fab_dout_ready`` low, so the miss makes the first line a victim
       whose WriteBack waits for data out. A FLUSH_ALL, a FLUSH_SET_WAY of
       that entry and a GROW_LOG of way 15 are each written 20 cycles after
       the fill, with the hold lasting 30,000, 2,000 and 4,000 cycles, longer
       than each command takes on an idle block. ``MAINT_STATUS`` is read
       back to back. When ``DONE`` is first read, the fabric must have
       completed the victim's WriteBack, the Evict of every line the command
       flushed and every WriteBack and Evict it accepted earlier, and memory
       must hold the stored data. ``DONE`` must also be read within 100
       cycles of the later of the fabric opening and the last flushed line's
       completion. Once the fabric is free each line must have left exactly
       once
     - Passes. Before the mend it failed in both simulators, with ``DONE``
       read while the victim's WriteBack had sent no data, 24,588 cycles
       after FLUSH_ALL, 44 to 48 after FLUSH_SET_WAY and about 1,590 after
       GROW_LOG
   * - ``tc_flush_done_held_cbo``
     - top
     - The same three commands and checks, with the held WriteBack sent by a
       CboFlush of a line modified in the L2 alone, then again after a
       SHRINK_LOG with a held WriteClean sent by a CboClean of such a line.
       ``DONE`` must not be read before the fabric has completed the
       WriteClean, and a flush of the cleaned line must send one Evict
     - Passes
   * - ``tc_flush_done_victim_traffic``
     - top
     - Four cores, each masked to two ways, store to 80 lines of four sets
       while data out is ready one cycle in ten, so misses keep making
       modified victims. Data out is then held low, and 300 cycles later a
       FLUSH_SET_WAY of an entry outside every mask or a GROW_LOG is written.
       When ``DONE`` is first read, every WriteBack and Evict that the fabric
       accepted before the command must have completed. ``DONE`` must be read
       within 2,000 cycles of the fabric opening while the traffic goes on,
       and in those cycles the fabric must hold a WriteBack or Evict open in
       every cycle, so that the writeback buffer never empties. Memory is
       checked line by line after the traffic
     - Passes. Before the mend it failed in both simulators, with ``DONE``
       read 16 to 20 cycles after FLUSH_SET_WAY and about 1,890 after
       GROW_LOG while 13 to 16 WriteBacks accepted before the command were
       still open
   * - ``tc_aging``
     - bank
     - Low queue starved by demand, head served after joining the demand round
       robin
     - Passes
   * - ``tc_index_drop_bank``
     - bank
     - DR-14. Index updates at full rate beside demand fetch hits, drops
       counted, an update to an absent line dropped
     - Passes
   * - ``tc_index_drop``
     - top
     - Retire reports driven at the pins for lines in the L2, for lines out
       of it, and one a cycle to a bank that three cores keep busy. Each
       logged entry sends or drops an update, an update of a line in the L2
       is written or dropped by a full queue, none is written for a line out
       of the L2, a written pointer starts one stream over the entries
       reported after it, no stream starts where the update was dropped, and
       streaming goes on after the drops. The reports carry ``svb_hit``, whose
       index updates set core 0's L1-I bits of lines it never fetched, so
       core 1 writes the lines after the first and writes them back before
       the stream starts. The InvalidateI clears the bits, and the banks then
       prefetch the lines instead of skipping them
     - Passes
   * - ``tc_mshr_full_exact``
     - top
     - Eight demand misses to one bank while the fabric holds their reads
       for 3,000 cycles. ``MSHR_FULL`` stays still with seven live, moves by
       exactly the cycles between two reads with eight live, and totals the
       cycles from the eighth read to the first CompAck at the pins plus at
       most 24. A ninth miss reads the fabric only after a CompAck
     - Passes
   * - ``tc_skip_rule``
     - top
     - RV-9. The skip rule of *Interface*, section Streams, judged on the SVB
       allocations of core 0. Sequences are logged through retire reports
       driven at the pins. A line asked for by a next-line fetch and followed
       by 14 other fetches and the head is the 16th newest and is skipped,
       and with 15 other fetches it is the 17th and is prefetched. A
       skipped entry counts as used, also with a clear hit bit, so the stream
       keeps four blocks ahead. An issued entry with a clear hit bit pauses
       the stream until its block is fetched. A line pending in the SVB for
       one stream is skipped by another. No allocation in the test is for a
       line among the core's last 16 fetches. The 17th newest line is still
       in core 0's L1-I, so the bank skips its prefetch and the stream
       allocates one line past four ahead. Core 1 writes and writes back
       every other line of a sequence that is in the L2 after it is logged,
       because the reports' hit bits set core 0's L1-I bits, as in
       ``tc_index_drop``
     - Passes
   * - ``tc_skip_claimed_entry``, ``tc_skip_claimed_entry_dropped``
     - top
     - TR-1. Core 0 streams a loop of 24 lines of one L1-I set. In each of
       16 rounds its L1-I holds a line X of the loop as its least recently
       used line, and the fetch of the loop head that starts the stream gives
       X up while cores 1 and 2 keep the bank busy, so the notice of X waits.
       The stream prefetches X and the core fetches X soon after, with 0 to
       3 cycles between misses. The fetch of X must be answered with the
       current value in every round, and at least one fetch of the test must
       claim an SVB entry. The second test gives X up without naming it, as
       if its notice were dropped, so the prefetch of X finds the bit set
       whenever it is not promoted
     - Passes
   * - ``tc_skip_allowance``
     - top
     - TR-4. One pass logs 24 lines three apart with clear hit bits and
       leaves them in the L1-I. The L1-I gives up the head and the last four
       through named victims, 16 other fetches push the lines out of the
       stream engine's filter, and the head starts a stream. Each of the 19
       lines held must be skipped exactly once at the prefetch lane and the
       four lines given up must be prefetched and streamed, which needs the
       allowance of every skip back. At least four blocks are consumed
     - Passes
   * - ``tc_prefetch_skip``
     - top
     - The skip rule on the same set-up with every other line held: each
       held line is skipped once, without a pause, and each line given up is
       prefetched, paused on (its hit bit is clear) and streamed
     - Passes
   * - ``tc_victim_notice_vs_fetch``
     - top
     - A victim notice meets a fetch of its line. In 24 rounds core 0's fetch
       of Y gives up X and a fetch of X follows 0 to 23 cycles later, with
       the bank busy in every other round. Core 1 then writes X, and core 0,
       whose L1-I holds X, must receive an InvalidateI for it
     - Passes
   * - ``tc_notice_drop_full``
     - top
     - Four cores each train four loops in bank 0, leave 16 blocks valid in
       their SVBs and fetch them in one burst each, all at once, every fetch
       with a victim. The notice-only transfers come faster than one tag
       operation a cycle, so ``NOTICE_DROP`` must move. Every line a core gave
       up is then written by another core, and the InvalidateI snoops for
       lines no longer held are answered without data and printed
     - Passes
   * - ``tc_notice_meets_fetch``
     - top
     - A notice is queued when its fetch reaches the bank. In 16 rounds core
       0's L1-I holds X from the bank, core 3 misses on Y of the same L1-I
       set, and the fabric holds that read for 800 cycles. Core 0 fetches Y,
       which gives X up and waits for the read, and fetches X 0 to 30 cycles
       later. In every other round cores 1 to 3 load other lines of X's L2
       set. The fetch of X must be answered before the fetch of Y, the banks
       must count every victim named as one notice applied or dropped, and
       core 1's write of X must send core 0 an InvalidateI. The rounds in
       which a notice was dropped are printed
     - Passes. In both simulators the notice of X was applied before the
       fetch of X arrived in every round, so no round reached a notice still
       waiting (``NOTICE_DROP`` did not move)
   * - ``tc_skip_claimed``
     - top
     - A retry of a claimed fetch names no victim. Core 0 trains a loop of 24
       lines of one L1-I set, and core 1 then writes the head and Y, the
       second line, so that neither waits in the SVB. In each of 24 rounds
       the L1-I holds Y and then X from the bank, and the head gives Y up
       without naming it, so Y's L1-I bit stays set. The head starts a
       stream, and core 0 fetches Y 0 to 11 cycles after the prefetch of Y
       enters its bank, giving X up, and then fetches X. Each fetch must be
       answered once. After a claim, X must not reach the bank again as a
       fetch-channel victim, and without one it must reach it once. Core 1's
       write of X must send core 0 an InvalidateI, and at least one skip must
       meet a claimed entry
     - Passes. In both simulators the skip met the claimed entry in 12
       rounds, the fetch came after the skip in the other 12, and no prefetch
       of Y was promoted
   * - ``tc_stream_all_in_l1i``
     - top
     - One pass logs 24 lines three apart with clear hit bits and leaves them
       in the L1-I. The head is given up and starts a stream. Every other line
       must be skipped exactly once at the prefetch lanes and be a skip of the
       stream model, ``PREFETCH_SKIP`` must equal the skips at the lanes and
       lie within the model's prediction, at least 23 prefetches must be
       issued, and no block may be consumed or dropped and no prefetch read
       the fabric. A skipped line that is given up and fetched again must
       miss the SVB. Then 16 lines of separate L1-I sets are logged and
       written out of core 0's L1-I by core 1, and the 15 after the head are
       served from the SVB to fetches that never retire, so no index update
       is sent. Core 2 writes each of them, and core 0 must receive an
       InvalidateI for every one
     - Passes. The 23 lines and 11 of the fillers after them were skipped,
       as the stream model predicted. The index queue is not filled, so an
       update dropped by a full queue is not tested
   * - ``tc_stream_start_storm``
     - top
     - TR-3. Cores 1 and 2 fill the data slots of one bank with loads while
       core 0 streams a 24-line loop there and sends the head of one of 24
       short trained loops in that bank every 16 cycles, for four rounds.
       The bank monitors time every prefetch, log read and log write from its
       low queue to its answer on the prefetch lane. No entry may wait more
       than 64 + ``LOW_QUEUE_DEPTH`` x (64 + 16) = 384 cycles, some entries
       must be marked as a new stream's, and every entry must be answered
     - Passes
   * - ``tc_filter_invalidated_line``
     - top
     - RV-7. Core 0 fetches a line, core 1 writes it and writes it back, and
       a stream from the head of its sequence then reaches it while it is
       among core 0's recent fetches. The InvalidateI has taken the line out
       of the filter, so it is prefetched and streamed. The other lines after
       the head have core 0's L1-I bits cleared in the same way as in
       ``tc_skip_rule``
     - Passes
   * - ``tc_stream_wait_lookup``
     - top
     - RV-8. Eight streams leave 32 prefetches from memory pending for 6,000
       cycles, so that a ninth stream finds no free SVB entry and waits. Core
       0 asks for that stream's next line meanwhile, and the line must not be
       allocated once the entries are filled. Core 0 then fetches the
       target's remaining lines, and the stream model, which holds the
       waiting stream until an entry is valid, judges the blocks it predicts.
       The target's lines after its head have core 0's L1-I bits cleared as
       in ``tc_skip_rule``, and the fillers' lines stay out of the L2
     - Passes in both simulators with the model judging
   * - ``tc_demand_offer_first``
     - top
     - RV-4. Core 0 streams four sequences in bursts of SVB hits, two of them
       in one bank with every third line read from memory, while core 1's
       demand fetches miss in that bank. Each demand fill must reach core 1
       within six cycles of its latency on an idle bank, and at least one
       must arrive while core 0's prefetch lane intake is saturated, or the
       case was not reached. The lines in the L2 after each head have core
       0's L1-I bits cleared as in ``tc_skip_rule``, and the lines read from
       memory stay out of the L2
     - Passes, without showing that a prefetch offer waited for lane room
   * - ``tc_bank_queue_storm``
     - top
     - Four cores send fetches, loads, stores, evictions and Cbo operations
       to lines of one bank of the reduced build. They log and stream code
       laid out in that bank, with next-line fetches kept in it, so its low
       queues hold their prefetches, log reads and log writes. Every 20 to
       120 cycles each core adds a burst: back-to-back fetches of different
       lines, back-to-back loads and stores, fetches behind data requests of
       their lines, or one operation on a line that the other cores meet in
       the same cycle. The fabric alternates open periods with holds of 60 to
       500 cycles, in which some of its readies stay low, the rest are ready
       30 % of the time, and reads and the cores' snoop answers are slow.
       The cores drive random payloads while their valids are low. Every
       response is checked against the reference model and every line's
       memory after a CboFlush sweep. A request unanswered for 10,000 cycles
       fails, and so does a run in which no fetch queue of the bank was ever
       full
     - Passes in both simulators at seed 1, run on its own branch. In each
       simulator every core's fetch queue in the bank was full for more than
       3,000 of the 16,000 cycles
   * - ``tc_bank_queue_storm_hot``
     - top
     - The traffic of ``tc_bank_queue_storm`` on ten lines in two sets of
       the bank, the fetch bursts of all cores on the same eight lines, and
       more external snoops
     - Passes in both simulators at seed 2, run on its own branch, with
       the fetch queues as full as in ``tc_bank_queue_storm``
   * - ``tc_tag_errors``
     - bank
     - Single and double-bit tag errors, records and interrupt
     - Passes
   * - ``tc_data_errors_bank``, ``tc_data_errors``
     - bank, top
     - Single and double-bit data errors and poisoned fills, poison on each
       response path. The bank test counts exactly one ``ERR_POISON_FILL`` for
       a fill poisoned in both beats, and ``tb_pb_mshr`` checks the same rule
       on its random fills
     - Both pass
   * - ``tc_error_meet_bank``
     - bank
     - A completion for no live transaction in each of 400 cycles, while two
       reads of a corrected granule, a corrected tag with a third read and a
       fill poisoned in both beats are reported. Each cycle's report counts
       both errors, the record is the tag or data error ahead of the
       ``FABRIC_ID`` and the ``FABRIC_ID`` ahead of the ``POISON_FILL``, and
       all 405 reports are counted
     - Passes
   * - ``tb_pb_mshr``, ``tb_pb_coh``, ``tb_pb_data_pipe``, ``regs_full``,
       ``regs_small``
     - unit, regs
     - Reports that meet in one cycle, each cycle's count, kinds and record
       checked against the model. ``tb_pb_mshr`` sends stray completions
       beside poisoned beats 0, beside both poisoned beats of a fill and beside
       stray read data beats 1, ``tb_pb_coh`` sends unexpected answers from
       two to four cores at once, and ``tb_pb_data_pipe`` reads beats with a
       corrected and an uncorrectable granule. The register testbench drives
       bank reports of 1 to 9 errors and checks ``ERR_COUNT``, ``OVERFLOW``,
       ``ERR_IRQ_STATUS`` and the record
     - All pass
   * - ``tc_error_log_capture``
     - top
     - The first error is recorded whole and later ones are counted with
       ``OVERFLOW`` set. A report near a release is recorded or counted, never
       lost. Each kind is then recorded in turn: tag and data errors, a
       poisoned fill, stored poison with one more flipped bit, a stray
       completion, a snoop answer that no snoop asked for, an empty way mask,
       log enables whose shares do not fit, double-bit errors in log lines,
       and a stuck tag bit reported as hard
     - Passes
   * - ``tc_way_mask_report_once``
     - top
     - Way masks that leave no way outside the log ways: a zero mask written
       twice, a full mask then zero again, masks of log ways only with two
       log ways, a SHRINK_LOG and a GROW_LOG under such a mask, and a mask
       whose one normal way a GROW_LOG turns into a log way. Each start of
       the condition reports ``WAY_MASK`` once and sets ``WAY_MASK_EMPTY``,
       misses under it report nothing and raise no interrupt after a clear,
       and their data is correct and kept in the L2
     - Passes
   * - ``tc_way_rules_meet_misses``
     - top
     - Streams of fetch, load and store misses of cores 1 and 2 to one set
       meet a configuration change, in 51 cases on fresh sets with the
       stream started 20 cycles after to 32 cycles before the change. The
       changes are way mask writes that swap the two cores' halves of the
       ways, and ``GROW_LOG`` and ``SHRINK_LOG`` of way 15 while core 1's
       mask names way 15 alone. After each case every way of the set is
       flushed in turn with ``FLUSH_SET_WAY``, and the line that leaves on
       the fabric pins gives the way of its miss. In a resize case a line
       that leaves earlier was in way 15, which is the only way a stream line
       can be replaced from. A miss whose fabric read is taken by the cycle
       in which the register write completes must be in a way of the old
       configuration. A miss that reaches the core pins ``SETTLE_CYCLES`` or
       more after the new configuration shows, in ``o_cfg`` for a mask (the
       cycle after the write) and in ``LOG_STATUS`` for a resize, must be in
       a way of the new one. Any other miss may be in a way of either,
       because *Microarchitecture* does not give the cycle in which a
       decision first uses a new mask or log way. No line may be left in way
       15 after a grow, every read matches the reference model, memory holds
       every line after the flushes, and each grow reports ``WAY_MASK`` once
     - Passes
   * - ``tc_poison_fill_once``
     - top
     - Fills poisoned in both beats (back to back and apart), in beat 0 or
       beat 1 alone, a fetch with every granule poisoned, a ReadUnique, and
       two pairs of lines filled back to back. Each fill with poison reports
       ``POISON_FILL`` once with its line's bank, set, way and address, the
       cores receive the poison bits, and a read-back by another core
       reports nothing
     - Passes
   * - ``tc_poison_meets_stray``
     - top
     - Reports that meet in one cycle. A ReadShared fill poisoned in beat 0
       or in both beats meets a completion for a writeback slot with no live
       transaction, taken with beat 0, one or two cycles before or after it,
       or with beat 1 three cycles after beat 0. A fill poisoned in beat 1
       meets it at beat 1, and a fill of one bank meets a completion of the
       other. Beat 1 of stray read data meets a stray completion of its own
       bank and of the other, and two or four cores send snoop answers that
       match no snoop in one cycle, to one bank and to two. The test checks
       at the pins that the transfers met as asked. Every report is counted
       in ``ERR_COUNT`` (stray transfers also in ``FABRIC_ID_ERROR``) and
       sets its kind's bit, and one of them is recorded whole with
       ``OVERFLOW`` set
     - Passes. Before the mend it failed in both simulators, losing a report
       when two met in one bank
   * - ``tc_stray_compacks_held``
     - top
     - The fabric holds the response channel for 300 cycles while it sends
       stray read data: eight reads to bank 0, sixteen to one bank with each
       ID twice, eight to each of two banks, and eight with IDs that name no
       bank of the build. The block may hold off the read data meanwhile.
       Within 1,000 cycles of the channel opening, every stray read gets
       exactly one CompAck after its beat 1, and each is counted once as
       ``FABRIC_ID``
     - Passes. Before the mend it failed in both simulators, losing 3 of 8
       CompAcks owed to one bank
   * - ``tc_error_interrupt``
     - top
     - ``o_irq`` against ``ERR_IRQ_ENABLE`` and ``ERR_IRQ_STATUS``. A kind seen
       while masked raises the pin once enabled, the pin follows the enable
       and drops when its status bit is written with 1, and a new error
       raises it again. A maintenance command does not raise it, and reset
       clears the status and the enables
     - Passes
   * - ``tc_error_counters``
     - top
     - Data and code traffic with Cbo operations, evictions, external snoops,
       stream prefetches, stray read data and completions, then errors
       injected in every bank. Each stray completion and each line of stray
       read data must add exactly one to ``ERR_COUNT`` and to
       ``FABRIC_ID_ERROR``. The bank and fabric interface counters and
       ``ERR_COUNT`` match the counts taken at the ports, and
       ``CTRL.COUNT_CLEAR`` clears them
     - Passes
   * - ``tc_registers``
     - top
     - Reset values of the identification registers, an unmapped address
       answered with PSLVERR
     - Passes
   * - ``regs_full``, ``regs_small``
     - regs
     - ``MAINT_STATUS`` read back to back from the end of an accepted write,
       starting in five consecutive cycles, so that every cycle around the
       end of the command is read. The commands end after one or two busy
       cycles, end without showing busy, or fail. Every read shows ``BUSY``
       or ``DONE``, and ``ERROR`` with ``DONE`` when the command failed.
       Way masks that name only log ways are reported once per start of the
       condition, which a mask write or a ``GROW_LOG`` of the way they name
       starts and a mask write or a ``SHRINK_LOG`` ends, and
       ``CFG_STATUS.WAY_MASK_EMPTY`` follows it
     - Both pass
   * - ``tc_svb_hit_latency``
     - stream
     - A stream fills the SVB, then isolated hits and hits every second cycle
       each give beat 0 two cycles after the lookup, four on the pins
     - Passes
   * - ``tc_svb_claim``
     - stream
     - DR-4, DR-12. Fetches claim pending entries, a claimed line is not
       claimed twice, and claimed data waits while every cycle has a lookup
     - Passes
   * - ``tc_svb_kill_states``
     - stream
     - InvalidateI of a valid entry, a pending one with late data and a late
       drop, a claimed one, and a claimed one that holds its data
     - Passes
   * - ``tc_svb_kill_vs_lookup``
     - stream
     - DR-2. InvalidateI and lookup of one line in one cycle for valid,
       pending and claimed entries, and a kill beside a hit on another line
     - Passes
   * - ``tc_svb_claim_drop``
     - stream
     - DR-4. Fetches claim four held entries, two of whose prefetches are
       dropped, and each fetch of a dropped block is resent once under
       backpressure
     - Passes
   * - ``tc_svb_lru``
     - stream
     - Replaced streams fill all 32 entries, further streams replace valid
       blocks in least recently used order and no pending or claimed one, and
       with every entry pending the allocation waits
     - Passes
   * - ``tc_svb_fill_and_hit``
     - stream
     - DR-11. Four streams fill the SVB while lookups hit at the pin rate, at
       least 600 hits in 3,000 cycles
     - Passes
   * - ``tc_stream_follow``
     - stream
     - A stream follows a log four blocks ahead to the end of its share and
       ends there once
     - Passes
   * - ``tc_stream_range_drain``
     - stream
     - A stream starts three lines behind the line the writer is
       packing. It reads no further line, issues the entries it holds, and
       ends once on the range rule after them, 33 prefetches in all
     - Passes
   * - ``tc_stream_pause``
     - stream
     - A clear hit bit pauses the stream until that block is consumed.
       Consuming another block does not resume it, and a paused block that is
       invalidated leaves it paused
     - Passes
   * - ``tc_stream_check_fail``
     - stream
     - DR-5. Streams end on an entry that differs from the miss, a bad first
       or later line, a line of another core or lap, and pointers to an
       unreadable line, a line in no share and a line past the window
     - Passes
   * - ``tc_stream_wrap``
     - stream
     - DR-5, ST-2. A stream across the wrap of a share with the lap bit
       toggled, and one that ends at the wrap because offset 0 still holds
       the previous lap
     - Passes
   * - ``tc_stream_generation``
     - stream
     - DR-10, SR-4. Streams replaced while their first log read or four
       dropped blocks are in flight. The replacing stream still has exactly
       four blocks ahead
     - Passes
   * - ``tc_stream_skip``
     - stream
     - Entries whose lines are valid in the SVB are skipped and counted, and
       a line that was killed is not skipped
     - Passes
   * - ``tc_stream_skip_pause``
     - stream
     - RV-6. A logged line with a clear hit bit that another stream holds in
       the SVB is skipped and pauses the stream until the core looks it up,
       and a line with a clear hit bit that the core has just fetched is
       skipped without a pause. The reference model flags any issue past a
       skipped clear-hit line that the core has not fetched
     - Passes
   * - ``tc_stream_withdraw_lookup``
     - stream
     - RV-8. A stream's request with a clear hit bit waits for the SVB behind
       a stalled low channel, and the core looks its line up. The request is
       withdrawn and counted as a skip, the line gets no SVB entry, and the
       stream leaves its pause and issues the next entry
     - Passes
   * - ``tc_stream_skip_withdrawn``
     - stream
     - A stream reaches a line that another stream's allocation holds, and
       that stream is then replaced, which withdraws the allocation. No skip
       is counted and the line is prefetched after the replacement. This is
       the case of ``rt_stream_5``
     - Passes
   * - ``tc_stream_gen_alias``
     - stream
     - SR-4, ST-1. A block left pending while its stream is replaced four
       times, so that the stream's generation comes round again before the
       block is dropped
     - Passes
   * - ``tc_stream_read_alias``
     - stream
     - A log read left outstanding while its stream is replaced four times.
       The old line returns first and must not be taken for the new stream
     - Passes
   * - ``tc_stream_pointer_burst``
     - stream
     - Pointers every second cycle, the fetch lane's rate, each stream
       replaced again at once
     - Passes
   * - ``tc_stream_disable``
     - stream
     - Pointers while streaming is disabled start no stream, and a live
       stream stops when streaming is disabled while its blocks still end
     - Passes
   * - ``tc_svb_stream_reset``
     - stream
     - Reset with streams, claims and fills in flight. A lookup in the first
       cycle after it finds no entry, and streams start again
     - Passes
   * - ``tc_stream_lane_pointer``
     - stream
     - Streams started from ``LB_POINTER`` beats, in consecutive cycles and
       beside a fetch pointer of the same cycle. A pointer to the line the
       writer is packing ends its stream with no log read, and on an idle
       channel the first log read must leave one cycle after its pointer.
       The reference model flags every first log read that leaves in the
       pointer's own cycle
     - Passes

Random tests
------------

Random tests run with random fabric latency and readiness, random lane
backpressure, random error injection where noted, and assertions on. Each
seed has a line of its own, named with a number at the end.

.. list-table::
   :header-rows: 1
   :widths: 30 10 42 18

   * - Test
     - Bench
     - Traffic
     - Status
   * - ``rt_bank_mixed_1`` to ``_3``
     - bank
     - All request classes of all cores on a few sets, walker and external
       snoops, on seeds 1 and 2 in the full build and 3 in the reduced one
     - Passes
   * - ``rt_bank_mixed_1_s11``, ``rt_bank_mixed_1_s14``
     - bank
     - The traffic of ``rt_bank_mixed_1`` on seeds 11 and 14, whose power-up
       values in the second simulator once failed the owner checker at the
       first reset edge
     - Passes
   * - ``rt_bank_errors``
     - bank
     - Mixed traffic with correctable errors flipped into the tag and data
       rows of its sets, on seed 4
     - Passes
   * - ``rt_top_coherence_1`` to ``_3``, ``rt_top_coherence_small``
     - top
     - Fetches, loads, stores and Cbo operations from four cores on a small
       pool of lines, with external snoops, on seeds 1 to 3 and seed 4 in
       the reduced build
     - Passes
   * - ``rt_top_streaming_1`` to ``_3``
     - top
     - The call-graph trace on all four cores with stores into code lines,
       external reads and writes of code and data lines and fabric
       backpressure, streaming and logging enabled, on seeds 1 to 3
     - Passes
   * - ``rt_top_errors_1``
     - top
     - Mixed traffic with poisoned memory and single-bit errors in the tag and
       data arrays. A data flip goes into a granule that a line of its set has
       held poisoned where there is one, and such a granule must read back
       poisoned
     - Passes
   * - ``rt_top_reset_1``, ``rt_top_reset_2``
     - top
     - Mixed traffic with resets at random cycles
     - Passes
   * - ``rt_top_second_snoop_1``
     - top
     - Four cores storing to and evicting a small pool beside code traffic,
       with Cbo operations, WriteBacks held back for up to 200 cycles,
       external snoops and random fabric readiness. At least 20 second
       snoops must meet an outstanding WriteBack
     - Passes
   * - ``rt_top_cbo_1``, ``rt_top_cbo_2``
     - top
     - The traffic of ``tc_cbo_race`` with random fabric readiness, more
       external snoops and 400 rounds of random lines, cores, Cbo operations
       and offsets, on seeds 1 and 2
     - Passes
   * - ``rt_top_log_resize_1``, ``rt_top_log_resize_2``
     - top
     - Fourteen random steps of log grows, shrinks, shares (some of one or
       two lines) and log and stream enables, each done as software must,
       while every core loops over lines of its own beside data traffic, on
       seeds 1 and 2. A step that would shrink or program shares with no log
       way left grows the logs instead, and each shrink is written just
       after a log line is sent
     - Passes
   * - ``rt_stream_1`` to ``_5``
     - stream
     - Random pointers, lookups, kills and bank answers with drops, poison
       and backpressure over random logs, on seeds 1 to 4. From
       ``rt_stream_2`` on, some log lines are damaged. ``rt_stream_3`` has
       small shares, toggles streaming and resets three times.
       ``rt_stream_5`` is the traffic of ``rt_stream_2`` on seed 13
     - Passes

Call-graph traces with hammocks come from ``dv/cases/gen_callgraph.py`` and
from the trace class of the top testbench, which makes them at test time from
the seed. Any trace kept as a test input is committed in ``dv/cases/`` with
the generator that made it. The RISC-V traces of ``dv/cases/`` come from
programs built with ``gcc-riscv64-unknown-elf`` and run in the user-mode
emulator of QEMU, as ``dv/cases/README.rst`` describes.

Measured targets
----------------

The unloaded latency target is met, and ``tc_unloaded_latency`` and
``tc_unloaded_latency_svb`` pass. On the call-graph traces the coverage target
is met, and ``tc_stream_coverage_callgraph`` passes in both simulators, with
86.5 % of opportunity misses served and discards at 15.7 % of fetch misses in
the second simulator, and 86.0 % and 15.1 % in Verilator (commit ``e06ad79``).
The loaded latency target is met, and ``tc_loaded_latency`` passes in both
simulators on commit ``e06ad79`` with a 99th percentile of 19 cycles (99.9th
percentile 24 cycles in the second simulator and 22 in Verilator). The coverage target on the
RISC-V traces is missed, and *Known issues* gives the figures measured. Its
test stays marked ``known-issue`` in ``dv/top/tests.txt``.
``tc_log_traffic`` meets the log traffic target and passes.

.. list-table::
   :header-rows: 1
   :widths: 16 24 40 20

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
     - ``tc_unloaded_latency_svb`` (SVB hit), ``tc_unloaded_latency`` (L2
       hit)
   * - Loaded latency
     - 99th-percentile demand fetch hit latency at most 20 cycles
     - Four cores fetching and streaming at full rate with data traffic
       through the whole window. Each demand fetch requested in the window
       and answered without a fabric read is timed from request to first
       beat, and the 99th percentile is reported
     - ``tc_loaded_latency``
   * - Coverage
     - SVB serves at least 80% of opportunity misses, discards under 30% of
       fetch misses
     - Recurring-stream traces. Opportunity misses answered with
       ``streamed`` set over all opportunity misses, and ``BLOCK_DISCARDED``
       over demand fetch requests
     - ``tc_stream_coverage``, ``tc_stream_coverage_callgraph``,
       ``tc_stream_coverage_riscv``
   * - Traffic
     - Log reads and writes under 25% of fetch traffic
     - ``LOG_READ`` plus ``LOG_WRITE`` over fetch requests at the core ports,
       counted in lines, on the coverage traces
     - ``tc_stream_coverage``, ``tc_log_traffic``

Each of these tests prints its figures on lines that begin with ``FIGURE``.
The workload tests replay every line of their traces within the runner's
time limit, in about two minutes each in the second simulator.

``tc_loaded_latency`` runs a 5000-cycle warm-up and then a 25000-cycle
window. Every core replays the call-graph trace ``callgraph_s1`` with no
think time and, in every cycle that has room for it, starts a data operation
with probability 0.3 on a pool of 64 lines. Each core is given 20 passes of
the trace and 20,000 data operations, more than the 30,000 cycles can take,
and the test fails if any core runs out of either before the window ends.
Only demand fetches requested inside the window are timed. The test used to
give each core four passes and 4,000 operations, so its data traffic stopped
10,815 cycles into the window and the rest of the window carried fetch and
streaming traffic alone.

The test also prints what its figure is measured against. A
passive monitor on each bank (``dv/top/pb_l2_bank_monitor.sv``) watches the
bank's fetch queue inputs, the arbiter's queue heads, candidates, pick in A,
data slot, issued operation and T2 feedback, the lane pushes and the lane
outputs. Queue time runs to the pick in A, and pipeline time from A to T3.
A fetch is followed by its id from its pick, and each T2 feedback goes to
the oldest fetch of that queue in the pipeline, so two fetches of one queue
can be in flight. The test
prints, for the 25000 cycles after its 5000-cycle warm-up, the share of data
slots used and the operations issued per 100 cycles of each kind in every
bank. It then splits the demand fetch hits at or above the 99th percentile
into crossbar, bank queue, pipeline (A to T3) and lane and port time, gives
the mean wait of each cause in the queue, and bounds the percentile that each
arbitration change could reach by removing the waits it addresses. The hits at
that percentile that never entered a bank fetch queue are counted apart with
their mean latency. They are fetches that claimed a pending SVB entry and
waited for its promoted prefetch. These
lines are diagnostics and are not checked. The test passes or fails on the
99th percentile alone. It also prints the 99.9th percentile
(``loaded_p999_first_beat``).

The loaded latency and workload tests print what the victim notices and
skips cost, beside the discard causes and recurrence figures: the victims
the core models sent, the notice-only transfers that reached the banks, and
the bank counters ``VICTIM_NOTICE``, ``NOTICE_DROP``, ``PREFETCH_SKIP`` and
``INDEX_DROP``, with the log writers' ``INDEX_DROP`` and the InvalidateI
snoops for lines a core no longer held. They are diagnostics, and the
targets are judged as before.

To read the coverage figures, the coverage tests follow every streamed block
inside the block (``pb_top_stream_probe``, through ``pb_l2_stream_if``) and
print the discards by cause, taking the first that applies:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cause
     - The discarded block
   * - Fetched
     - arrived while the core model's L1-I held the line or had a fetch of
       it in flight, through a demand or a next-line fetch
   * - Paused
     - belonged to a stream that was replaced while paused
   * - Past the end
     - was not fetched by the core within 2,000 cycles after the discard, so
       the stream ran past the end of the recurring sequence
   * - Other
     - was fetched again within 2,000 cycles after the discard

For the fetched cause they print how long before the block arrived the core
last fetched the line. They also print the share of each stream's first to
eighth blocks that were used, and the median and 90th percentile of the
cycles from the demand miss that started a stream to its pointer, its first
SVB entry and its first block at the SVB, beside the cycles from one demand
miss to the next. A stream's pointer is taken from the ``LB_POINTER`` beat on
the prefetch lane, or else from the fetch data.

The workload tests also print where each opportunity miss that the SVB did
not serve was lost (``lost_by_cause``). Each retired miss is matched with the
next demand fetch of its line, and the first cause that applies is taken:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cause
     - At the missed fetch
   * - Late
     - a stream gave the line an SVB entry, or skipped it because the core had
       looked it up, within 256 cycles after the fetch
   * - Discarded
     - a block of the line was discarded within 2,000 cycles before the fetch
   * - Starting
     - a stream of the core was checking its first log line or waiting for a
       log line
   * - Paused
     - every stream of the core was paused, ended or idle, and one was paused
   * - Ended
     - every stream of the core was ended or idle
   * - Other lines
     - a stream was issuing, but none reached the line

They print ``POINTER_LOST`` for each core as well. The workload tests print for each trace the recurrence as
"Temporal Instruction Fetch Streaming" measures it in section 4.2: the share
of misses that repeat an earlier stream (head and opportunity) and the median
length of those streams in misses. The study finds 94 % of misses in
recurring streams. A trace under two thirds of that share, or with a median
stream shorter than ``BLOCKS_AHEAD`` misses, is marked as recurring far less
than the study's workloads.

Prefetch aging is checked alongside the loaded latency. Each bank asserts that
a low or walker queue head joins the demand round robin once it has waited 64
cycles, and the test reports the longest wait of any head. Counters read
through the APB are cross-checked against the counts of the testbench where the
ports show the same events. A target that is missed stays as it is and is
listed in *Known issues*.

Cover points
------------

The cover points are cover properties in bind modules under
``dv/coverage``, one file for each RTL module that they watch. ``make
coverage`` reports the count of each and fails on a point that no run hits,
unless ``dv/coverage/exclusions.txt`` lists it as a known gap with its reason.
Every point of the list below is written:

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
  data errors in each beat and granule, a poisoned fill, a log line error,
  and several reports of one bank in one cycle
* a bank holding read data for its stray CompAcks, and a write-back that a
  flushing command collected, waited for in the engine's drain
* an aged head joining the demand round robin, and a demand head waiting on
  class 1
* a second fetch head picked while the first is in the pipeline, a fetch held
  by a data request of its line, a fetch picked over a ready data request, an
  aged data head picked in the first demand tier, an offer that answers no
  core waiting below demand and aging back into the urgent class, a low
  slot operation held back for a fetch, and an aged walker step held back for
  a low head that waits for the slot
* each lane full, snoop credits at zero, the ordered output queue full, the
  writeback buffer full
* index updates dropped in the log writer and in the bank, retire reports
  dropped
* a log write wrapping its share, the lap bit toggling, a log grow retry, a
  shrink with log operations in flight
* a stray read and a stray completion
* reset in each stream state, during the walk, and a request in the first
  allowed cycle

The victim notices, the skip and the stream start order add the points below.
They are not written yet:

* a notice dropped on a full queue, and a waiting notice dropped by a fetch,
  a promotion and a notice-only transfer of its line
* a notice in the tag pipeline held by the set interlock against a later
  operation on its set
* a prefetch skipped, a promoted prefetch that found the L1-I bit set, a
  skip that found its entry claimed, and a skip of a killed entry
* a new-stream entry going ahead of an older one, and one held back by an
  entry that has waited 64 cycles
* a paused and an ended stream replaced while another one is streaming
* a pointer returned ahead of the data, and one held for the data because
  the prefetch lane had no room

Later checks
------------

``make mutants`` is part of CI. It applies each active row of the mutant
table (``dv/mutants/mutants.tsv``, 84 one-line RTL faults, each with the test
that must catch it) to its own copy of the sources, and runs the test in the
second simulator. All rows are active and every module file with logic has
rows. The first draw gave two rows to each block, rows were added for the
coherence engine and the streaming units when they were written, and rows
M07, M23 and M27 left the table when their lines were rewritten. Rows M40 to M87
were drawn per module file, two for each file that had none, which covers the
RAM rows and held addresses, the register counters and error log, the core
port and its parts, the crossbar, the bank queues, the tag pipeline and its
decision units, the data RAM, the MSHR entry, the SVB data store, the stream,
its log check and share lookup, and the low channel arbiter. ``pb_tag_ram``
and ``pb_ram_1r1w`` hold no candidate line and have no rows.
Of these 48 rows, 34 are control lines, because many of the small files
hold control lines only. Row M11 is an equivalent fault, proved with the
proof that the table names, and no row is waived.

Twelve of the 48 rows drawn per file survived their tests at first, and M66
ran into the wall-clock limit, because its test hung without a watchdog.
New checks kill all thirteen:

* ``tb_pb_ram`` runs random traffic through held addresses on flop and macro
  builds of both RAM wrappers (M40, M44, M45).
* ``regs_full`` preloads the error count near its top and checks that it
  saturates (M48). The count is forced, because billions of reports take too
  long to simulate.
* ``tb_pb_bank_arb`` checks that the walker and snoop queues are ready
  whenever they have room (M64). It models the two demand tiers, the class
  of offers that answer no core with its 16-cycle age, the second fetch head,
  the slot kept for a held fetch and the aged walker step held back for a
  low head that waits for the slot, and checks every pick against them. A
  quarter of its requests go to six shared lines, so that fetches meet data
  requests and fetches of their line, and in every fourth phase of 250
  cycles one core fetches alone, so that second heads issue. Once every 1000
  cycles the bench lets the low queues drain, loads fetches, one prefetch a
  core and walker steps that need no slot, and stalls the pipeline for 70
  cycles, so that the prefetches and a walker step age behind the fetch in
  the issue register and meet a busy slot together. This phase was added
  with the hold of the walker step, and the run grew from 6000 to 9000
  cycles of traffic, so that the random traffic outside the phase is not
  shorter than before. The bench fails when no second head issues, none is
  decided while its head waits, no offer that answers no core is taken, no
  fetch is held by a data request or no aged walker step is held back.
* ``tb_pb_tag_pipe`` fills a set of its own and checks each victim against
  the replacement rules, flushes a modified line and checks that it is read
  for its writeback (M67 to M71), and ends a hung run with a cycle watchdog
  (M66).
* ``tb_pb_low_arb`` is a bench of the low channel arbiter alone. It checks
  the handshakes, that an offer stays until it is taken, and that of two
  waiting requesters the one not served last goes first (M86, M87).

Each of these tests passes on the unchanged RTL in both simulators. The
whole table was last run by the mutant runner with the options of ``make
mutants``, and every row passed, M11 proved equivalent and the rest killed.

CI also runs line and branch coverage of ``rtl/`` with a 90 % goal and the
cover points above (``make coverage``), and the formal proofs at small sizes
(``make formal``), described below. Every Verilator model is built with line
and cover point coverage, the full-size top included, so every top-level test
counts and the models of ``make test`` serve both. In CI ``make coverage``
takes the coverage files of the runs that ``make test`` has just passed
instead of running them again. Only lines that hold a statement count as
lines. Points inside ```ifndef SYNTHESIS`` blocks are left out, and
``dv/coverage/exclusions.txt`` gives every other exclusion with its reason.
With the full-top tests counted, ``make coverage`` in the CI run of commit
``f3e6612`` measured 99.5 % of lines, 98.9 % of branches and 153 of 156 cover
points hit. The other three are listed in ``dv/coverage/exclusions.txt``, one
as a known gap with the tests that tried it and two that cannot happen in this
design (see ``dv/coverage/README.rst`` for the tests that ran).

Formal proofs
-------------

Each proof is a SymbiYosys job (``dv/formal/<name>.sby``) over a harness
module (``dv/formal/<unit>_formal.sv``). The harness instantiates one RTL unit
at small sizes, constrains its inputs with assumptions as the unit's protocol
requires, keeps the auxiliary state that the property needs (shadow counts, one
tracked entry chosen freely by the solver), and asserts one expression a
cycle. A proof is unbounded where the property-directed reachability engine
closes it, or where k-induction closes it with the invariants that the harness
also asserts, and otherwise bounded to the depth in its file, counted in cycles
from reset.

``make formal`` runs every ``.sby`` file in ``dv/formal``, two at a time, and
prints one line per proof with its result, engine and depth or "unbounded",
and its run time. A failed proof, an undecided one, an error and a time-out
(``FORMAL_TIMEOUT``, 1200 s a proof) each fail the target. A proof that finds a
real fault keeps its file and gets a first line ``# known-issue: <reason>``.
It is then run and reported as a known issue but not counted, and it is listed
in *Known issues*. A listed proof that passes fails the target, so the mark is
taken off once the RTL is fixed. Logs and counterexample traces are written
to ``build/formal/<name>/``.

Each property is also written as a concurrent assertion in a checker module
that is bound into its unit (``dv/formal/<unit>_<property>_sva.sv``). The
checker is in the file list of the unit's testbench, so every run of that
testbench in both simulators checks it. The checkers follow every entry
instead of one tracked entry.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Unit and sizes
     - Depth
     - Run time
     - Checker runs in
   * - ``pb_fifo_order``
     - Entries leave in push order, each once, and the count, empty and
       full outputs match the entries held
     - ``pb_fifo``, ``DEPTH`` = 3, ``WIDTH`` = 2
     - Unbounded
     - 2 s
     - ``tb_pb_fifo``
   * - ``pb_bank_lane_order``
     - Answers and snoops leave a response lane in the order they were
       written, each once, with their own header and beat number, a data beat
       lands in the line it was sent for, and the room equals the depth less
       the entries and reservations
     - ``pb_bank_lane``, ``DEPTH`` = 4 (two lines), data cut to 2 bits
     - Unbounded
     - 161 s
     - ``tb_pb_bank_lanes``
   * - ``pb_svb_end_once``
     - Every streamed block ends exactly once, only while it is open, before
       its entry is given to a new block, and with its own stream and
       generation
     - ``pb_svb``, 32 entries, lines from a set of four addresses, data store
       left out
     - 14 cycles
     - 66 s
     - ``tb_pb_stream``
   * - ``pb_bank_arb_aging``
     - A low queue head that has waited ``AGING_LIMIT`` cycles issues in the
       first demand tier, with its hurry bit, after at most one other
       first-tier issue from each of the four fetch queues, the four data
       queues and the walker, nine in all. No index update, no low queue op
       without its hurry bit and no walker step that has not aged is picked
       while a fetch or data queue has a head ready
     - ``pb_bank_arb``, full lanes, no data operation held in A1, feedback
       one cycle after acceptance and never a retry for the tracked queue or
       the walker, one low queue active, the walker active with every kind of
       step, one request kind per queue. The fetches of a core are for one
       line and its data requests for another. The priority is checked on
       one fetch or data queue chosen by the solver, which is then never
       retried. The issue register holds a pick until no stall holds it, so
       each issue is judged against the wait of the cycle of its pick
     - Unbounded (k-induction, k = 2)
     - See below
     - ``tb_pb_bank_arb``
   * - ``pb_mshr_waiters``
     - Every waiter given to an MSHR entry (a merge, or a first requester
       that the allocation brings) is held by that entry until it is
       answered, and leaves it once, and no two entries read one line from
       the fabric at once
     - ``pb_mshr``, allocations into entries 0 and 1, four waiters each, two
       lines, one request in flight
     - Unbounded
     - 40 s
     - ``tb_pb_mshr``, ``tb_pb_bank``
   * - ``pb_coh_owner``
     - At most one L1-D holds a line in E or M, and then no other L1-D holds
       it. E is granted only while no other core holds a copy in its L1-D,
       L1-I or SVB. Every copy has its presence bit, and an E or M copy has
       the owner flag with its core as the only sharer
     - ``pb_coh`` with ``pb_tag_decide``, two cores, two lines, one way of one
       set, one MSHR
     - Unbounded
     - 88 s
     - ``tb_pb_tag_pipe``, ``tb_pb_bank``
   * - ``pb_tag_pipe_victim``
     - A miss never takes as its victim a way whose line has an active
       tracker
     - ``pb_tag_pipe`` with ``pb_coh``, two sets, tag RAM and SECDED units
       replaced by free values
     - 16 cycles
     - 88 s
     - ``tb_pb_bank``

Run times are those of the ``make formal`` of the last ``.ci/run``, with
every proof started at once on eight cores: the FIFO, victim, SVB, MSHR,
owner and lane proofs passed in 1, 42, 44, 50, 51 and 66 s. The aging proof's
time is from a later ``make formal`` on a machine shared at a load of about
47, where it passed in 115 s, most of them spent reading the design. The SVB
proof is bounded because the reachability
engine does not close on 32 entries within the time limit. Fourteen cycles
cover an allocation, a prefetch's two data beats, a hit or a claim, a kill and
a replacement of the same entry.

The aging proof is unbounded. A head needs 64 cycles to age, so a bounded
proof needs over 80 cycles, and with the issue register that depth no longer
finishes within the time limit. The harness instead keeps its own count of
the tracked queue's requests and of its head's wait (the specification's
counter), and records whether the head was due, aged and not in flight, at the
pick of the op in the issue register. It keeps the walker queue's count and
its head's wait in the same way. It counts the ops accepted from picks made
while the head was due that the first demand tier can serve ahead of it: the
fetch and data ops, and the walker steps picked after their own wait reached
``AGING_LIMIT``. For the priority it follows one watched fetch or data queue
and records whether that queue's head was ready at the pick.

The bound of nine passes follows from the classes. The first tier is one round
robin of 13 places (four fetch queues, four data queues, four low queues and
the walker), and an aged low head stays in it until it issues. A data head
joins it after ``DATA_AGE_LIMIT`` cycles. Younger data heads, the offers that
answer no core before ``SILENT_AGE_LIMIT``, the low class and the index
updates are below it and never go while the aged head is ready. The urgent
class goes ahead of it and is not counted. While the head waits only for the
data slot, the only first-tier op that needs no slot is an aged walker init or
way clear, and the arbiter holds that step back, so the pointer never moves
past the head before it issues. Each other place passes the head at most once,
which is 12 in general and nine in this harness, whose other low queues are
idle. A fetch queue's second head takes its queue's place, so it adds no pass.
In cycles the head issues within ``AGING_LIMIT`` plus these first-tier issues,
the urgent issues and the pipeline depth.

The harness asserts these invariants, which k-induction proves together with
the property:

* the tracked queue's count, head age and park state equal the harness's
  count, wait and ops in the issue register and in feedback, and the queue is
  never held after a retry
* the walker queue's count, head age and park state equal the harness's count,
  wait and steps in the issue register and in feedback, and the walker is
  never held after a retry
* the watched queue's count and park state equal the harness's count and its
  ops in the issue register and in feedback, and the queue is never held
* every fetch and data queue has an op in flight exactly while the issue
  register or the feedback holds one of its ops, its count is within its depth
  and its write pointer is its read pointer plus its count
* every live entry of a core queue holds the one request that the harness
  pushes into it, every live fetch entry but the head is marked as the line of
  the entry before it, no live fetch entry is marked as held by a data
  request, and no fetch queue has a second head offered, in flight, decided
  or sent back
* the other low queues are empty, and neither the issue register nor the
  feedback holds one of their ops
* the demand round robin's priority mask is contiguous from its pointer up
* while the head is due, the ops counted, plus one for a counted op still in
  the issue register, plus the places that the round robin still serves ahead
  of the tracked queue, are at most nine. Those places are the fetch and data
  queues left below the pointer, or, once the pointer has passed the tracked
  queue, the walker if the pointer has not passed it too and all eight fetch
  and data queues after the wrap
* while the head is not due, the count is zero unless the issue register holds
  the head's own due pick

The invariants name the count, pointer, entry and park registers of the core
queues, the second-head registers of the fetch queues, the same-line marks of
the fetch queues and the arbiter, the tracked queue's head age, the walker
queue's count and park registers, the walker's head age and the demand
arbiter's priority mask.

A cover run of the harness in a copy with ``AGING_LIMIT`` set to 4 reaches, at
cycle 6, a state in which the tracked head is due and an aged walker step that
needs no slot waits while the slot is busy, so the hold of the walker step is
within the proof's reach. The fetches of a core are for one line and its data
requests for another, so the proof does not cover a second fetch head or a fetch held by a data request
of its line. Both are checked by ``tb_pb_bank_arb``. The walker is never
retried in the harness, because a retry only takes its head out of the round
for a while and leaves its wait as it is.

To check that the proof can fail, five faults were planted in copies of the
RTL outside the repository: an aged low head that stays out of the first tier,
a head age that does not stop at ``AGING_LIMIT``, a round robin whose pointer
never moves, a first tier that yields to a ready low class, and an aged walker
step that is no longer held back for a low head waiting for the slot. Each
makes the induction fail, the second on the head age, the fourth on the
priority and the other three on the count of passes. With ``AGING_LIMIT`` set
to 4 in a copy of the package, a bounded run of the harness without its
invariants finds a trace from reset for the second fault, in which the head
issues without its hurry bit at cycle 11. With ``AGING_LIMIT`` set to 8, the
unchanged RTL still passes the proof. Without the hold of the walker step,
``tb_pb_bank_arb`` fails as well. Its aging checker finds aged low heads
passed over 14 and 15 times, against the bound of 12, and the round robin
moving past them.

The aging checker in the unit testbench runs without the proof's limits. It
allows an aged low head at most one turn of the 13-way demand round robin,
counting the demand issues made while the head is ready. The count restarts
when the head is issued or stops waiting, and when another demand op goes
while the head lacks lane room, because the round robin may then move past it.
A head that lacks only the data slot keeps its turn, so its count goes on. The
checker also checks that the round robin never passes over a first-tier low
head that has lane room while the pointer has not yet passed it, and that
every low head that has waited ``AGING_LIMIT`` cycles is marked aged.

The MSHR proof drives ``pb_mshr`` through its own ports as the decision
stage does. A read that finds a live entry of its line merges when the entry
can take it and otherwise waits, and a read that finds none allocates the
lowest free entry. The request that an entry offers is taken at any time and
decided in any later cycle, and a replay may be answered, retried, merged into
another entry or miss again into a second entry of its line. Decisions reach
the entries a cycle later, as from T3, and no decision is made while one of
them changes an entry, which is what the interlock of the tag pipeline
ensures for every operation on the set. Read data, CompAcks and promotions
come at any time they are expected. Because every choice of the arbiter is
left free, the proof holds for any arbiter that keeps these rules. The
environment allocates into the first two entries only, takes one request at a
time, and sends no victim writebacks and no CMO or maintenance work. With
all eight entries in use the reachability engine ran 10 minutes without
closing.

The owner proof joins the trackers of ``pb_coh`` to the decision units
(``pb_tag_decide``, ``pb_tag_core_op``, ``pb_tag_complete`` and
``pb_tag_victim``) over a directory row that the harness keeps. One
operation is decided a cycle and its row is written at once, which is the
order that the interlock and the row forwarding of the tag pipeline give to
operations on one set. Those two mechanisms are not part of this proof. The
harness models each core's L1-D copy (I, S, E or M) and its L1-I or SVB copy.
A core asks only for what its copy allows, except that an Upgrade may arrive
after an invalidation. It drops clean copies silently, writes an E copy into
M, writes back an M copy, and answers each snoop in any later cycle from the
copy it holds. Completions of the trackers, fills of the one MSHR and
external snoops are decided in any cycle. A miss takes its victim through
``pb_tag_victim`` among the ways that no tracker or MSHR holds, as T1 does.
With one way, every miss to the other line evicts a line, so the
back-invalidation of a held victim is part of the proof. Cbo operations and
walker steps are left out.

The victim proof runs the whole tag pipeline, with its interlock and row
forwarding, against the trackers of ``pb_coh``. The arbiter's choice is free:
any operation on either set whenever the pipeline does not stall, and a
completion whenever the trackers offer one. The tag RAM returns any row on
every read and the SECDED decoders report any correction, so every row and
every tag error is covered. The MSHR lookup, the lane room and the snoop
answers are free as well. The proof is bounded because the reachability
engine does not close on the pipeline's rows. Sixteen cycles cover a reset,
the first decision in T3 at cycle 5, every tracker allocated in the cycles
after it, and a tracker that collects its answer, offers its completion,
passes the five stages and is released by cycle 12, each with a later miss on
the same set behind it.

The MSHR and victim harnesses read internal state through hierarchical
references, which the formal front end accepts. The MSHR proof counts the
waiters that each entry holds, and the victim proof reads the active trackers
with their sets and ways. The owner proof reads only its own model and the
ports. In the owner proof, registers without a reset start at zero
(``setundef -zero -init``). From any start value the reachability engine had
not closed the proof after 5 minutes. Every such register in ``pb_coh`` and
in the harness is written before it is read.

The checkers in the testbenches follow every entry and every decision. The
MSHR checker is bound into each ``pb_mshr_entry`` and compares the waiters
held with those given less those answered. The line check is the
``a_one_read`` assertion of ``pb_mshr``. The owner checker is bound into
``pb_tag_pipe`` and checks, for every decision in T2, that no row is written
with an owner flag beside more than one sharer, that an E grant finds no
other copy in the entry it reads (unless a write tracker has removed them)
and leaves that core as the only sharer with the owner flag, and that a
shared grant leaves the core a sharer without the owner flag. Like the other
checkers, it is off in reset and in the first cycle after it, since T2 holds
random power-up values until the first reset edge. The L1-D copies
themselves are followed by the proof's model only. The victim checker is
bound into ``pb_bank`` and reads the trackers of ``u_coh`` at every MSHR
allocation with a victim.

Each property was shown to fail with one planted fault, on a copy of the
RTL:

.. list-table::
   :header-rows: 1

   * - Property
     - Fault planted
     - Result
   * - ``pb_mshr_waiters``, waiters held
     - A merge leaves the waiter count of ``pb_mshr_entry`` unchanged
     - Fails at cycle 6
   * - ``pb_mshr_waiters``, one read per line
     - The lookup of ``pb_mshr`` matches owned writebacks in place of live
       reads
     - Fails at cycle 6
   * - ``pb_coh_owner``, one owner
     - ``pb_tag_core_op`` never sees another core's ownership on a
       ReadShared hit
     - Fails at cycle 5 through the presence check, which implies this
       one. With the presence and E checks taken out of the copy of the
       harness, fails at cycle 5 through this check
   * - ``pb_coh_owner``, E alone
     - ``pb_tag_core_op`` grants E on a ReadShared hit without looking at
       the L1-I presence bits
     - Fails at cycle 4
   * - ``pb_coh_owner``, presence
     - ``pb_tag_complete`` leaves the requester out of the sharers when a
       tracker completes a ReadShared
     - Fails at cycle 8
   * - ``pb_tag_pipe_victim``
     - T1 of ``pb_tag_pipe`` leaves the tracker ways out of the eligible
       ways
     - Fails at cycle 9

The checkers in the testbenches were run against three of these faults in
the second simulator. The waiter fault fails ``tb_pb_mshr`` through
``a_waiters_held``, the E grant fault fails ``tb_pb_tag_pipe`` and
``rt_bank_mixed_1`` through ``a_unique_alone``, and the victim fault fails
``tc_victim_under_snoop`` and ``rt_bank_mixed_1`` through ``a_victim_free``.

The owner and victim proofs end such a run in ERROR rather than FAIL. Their
engine reports the failing assertion and its cycle in the log, and then the
witness converter (``yosys-witness aiw2yw``) stops with an internal
assertion error while it maps the trace onto their registers, so no trace is
written. ``run.py`` counts both results as failures.
