Known issues
============

Every unit of the block is built and wired into ``pb_l2_top``: the banks, the
core ports and crossbar, the streaming units (SVB, stream engine and log
writer of each core), the fabric interface with its writeback buffer, the
maintenance engine and the registers. The issues below are checks that have
not run or not finished, targets that the design misses, tests that fail, and
limitations of the design. A release has all its features and no known data
corruption or hang, and it passes ``make pnr``.

Layout and netlist checks
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - No layout of the whole top is made. The wires between units are
       estimates (100 um inside a core's group and 200 um elsewhere), and
       the reset register's net and the clock skew between units are never
       laid out
     - The two-bank top is far past what one layout run takes here. A
       layout of the top would also time the reset register's net
       unbuffered until placement repair, because the router times an ideal
       net as it stands
   * - The bank's synthesized and routed netlists of the current RTL have not
       been proved equal to it (``make equiv PNR_UNIT=pb_bank``)
     - Its proof was started beside CI and stopped when the machine ran out
       of memory. The synthesized bank was proved equal on ``b85ae1d`` (261
       s), and every other unit's two netlists are proved equal on the
       current RTL
   * - The ports of the bank and the crossbar are timed against one of the
       unit's own registers (``-reference_pin``), without removal of the
       clock path common to the port and that register, and the register
       can lie anywhere in the tree
     - The common path adds the early and late gap at that register to each
       check (about 24 ps in the crossbar at the slow corner), and a
       register far from the tree's mean shifts the port budgets by up to
       the skew. Synthesis reads the option as the clock at that pin
   * - At gate level ``tc_registers`` is no longer run, and the gate-level
       runs predate the registered reset
     - An earlier run was stopped by the out-of-memory killer at 6.7 GB.
       ``tc_reset_alone`` and ``tc_unloaded_latency`` pass on the two-bank
       netlist of ``410f3b4`` (``make gatesim``)

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Synthesis of the two-bank top (``make synth-small``) has not been run
       on the current RTL. On commit ``ebc3b63`` it missed 450 MHz by
       120.1 ps, on paths into the stream engines' lookup setup register
       that the current RTL has moved behind that register
     - ``make synth`` and ``make pnr`` do not take the two-bank top. The
       full-size top meets the clock (``make synth``), and ``make pnr``
       synthesizes each unit of the two-bank build on its own
   * - The synthesis of five units of the two-bank build misses their
       budgets before layout: the bank by 58.3 ps (total -1,700.5 ps), the
       log writer by 61.9 ps, the fabric interface by 7.3 ps, the crossbar
       by 3.1 ps and the low channel arbiter by 1.9 ps (``make synth-small
       PNR_UNIT=<unit>`` as run by ``make pnr`` on ``fb25c90``)
     - Every miss lies on a port with its unit budget, and the layout of each
       unit meets every sign-off figure after repair, so ``make pnr`` goes on
       past a negative synthesis slack by design. The full-size bank alone
       meets its budgets with +8.5 ps (``make synth-bank``)

Missed targets
--------------

Each figure is the best measured in the design as it stands.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Coverage on the RISC-V traces: the SVBs serve 78.5 % of opportunity
       misses in Verilator and 78.0 % in the second simulator (target at
       least 80 %), with discards at 26.4 % and 27.3 % of fetch misses
       (target under 30 %, met) and log traffic at 10.3 % and 10.4 %
       (``tc_stream_coverage_riscv``, seed 1, commit ``e06ad79``). Two attempts on the design with exact L1-I
       presence have run: the victim notices, the skip and the new stream
       start order gave 75.6 %, and the first log read sent in the pointer's
       cycle with the log line checked as it arrives gave 78.0 %
     - Of the opportunity misses in the second simulator's run, 5.7 % were
       reached by their stream only after the fetch, 0.6 % had their block
       discarded first, 3.0 % were missed while a stream was still starting,
       1.8 % while the other streams were paused, and 10.9 % while the
       streams followed other lines. A start of no latency at all could win
       back at most the first two shares. The median stream start from the
       demand miss is 10 cycles to the pointer, 25 to the first prefetch's
       SVB entry and 39 to its block, against 35 to the next demand miss.
       These traces recur far less than the workloads of "Temporal
       Instruction Fetch Streaming" (section 4.2): 54 to 63 % of their misses
       repeat an earlier stream, against 94 %, and the median repeating
       stream is two to three misses long. Of the discards, 11.7 % are lines
       the core already held when the block arrived, 62.5 % belong to
       streams replaced while paused and 22.1 % to streams that ran past the
       end of their sequence
   * - Coverage on the call-graph traces meets its target by about six
       points: 86.0 % in Verilator and 86.5 % in the second simulator, with
       discards at 15.1 % and 15.7 % (``tc_stream_coverage_callgraph``,
       commit ``e06ad79``)
     - Listed because it is the margin of a target, not a miss

Tests marked as known issues
----------------------------

Each test below is marked ``known-issue`` in its ``tests.txt``. It is run and
reported by ``make test``, but it is not counted and does not fail the
target. A test stays marked until it has passed in both simulators.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reason
   * - ``tc_stream_coverage_riscv``
     - The design misses the target, as given above
   * - ``tc_stream_coverage``
     - It runs four cores on one trace in near lockstep, a stress test of
       shared pointers rather than one of the recurring-stream traces of the
       target. The newest index pointer often points at the end of another
       core's log that is not yet written

Tests that do not reach their case
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reason
   * - ``tc_notice_meets_fetch`` does not reach a notice that is still
       waiting when the same core's fetch of its line arrives. In both
       simulators every notice was applied first and ``NOTICE_DROP`` did not
       move, also with other lines of the victim's L2 set loaded by three
       cores
     - The test checks the outcome of the order it does reach: the fetch of
       the victim line is decided ahead of the fetch that named it, and the
       L1-I bit stays set, so a later write reaches the core as an
       InvalidateI
   * - ``tc_stream_all_in_l1i`` leaves out the index update by serving
       fetches that never retire. It does not fill a bank's index queue, so
       an update dropped by a full queue is not tested there
     - The index queue's own drop is tested in the bank bench
       (``tc_index_drop_bank``)
   * - A skip that is handled as a drop is not checked against
       ``BLOCK_DROPPED``, and *Interface* does not say whether it counts
       there
     - ``tc_skip_claimed`` checks the block's ending and the resent fetch

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - The MSHR proof allocates into two of the eight entries, takes one
       request at a time and leaves out victim writebacks, Cbo and
       maintenance work. The owner proof decides one operation a cycle on one
       set with one way and one MSHR, without the tag pipeline's interlock
       and forwarding, Cbo operations or walker steps, and starts registers
       without a reset at zero. The SVB and victim proofs are bounded, at 14
       and 16 cycles. The arbiter aging proof is unbounded, but drives each
       core's fetches to one line and its data requests to another, so it
       does not cover a second fetch head or a fetch held by a data request
       of its line, and it never retries the walker
     - The unbounded engine ran 10 minutes on eight MSHR entries and 15
       minutes on the SVB without closing, and does not close on the tag
       pipeline's rows. ``tb_pb_bank_arb`` checks the second fetch head and
       the held fetch against its model
   * - A failing owner or victim proof ends in ERROR without a trace
     - The witness conversion of SymbiYosys stops on these models after the
       engine reports the failing assertion and cycle. The runner counts the
       ERROR as a failure
   * - Proof run times depend on the load of the machine, against a wall
       clock limit of 1,200 s each
     - On a machine at a load of about 47, ``pb_coh_owner`` ran past the
       limit once and passed in 182 s alone. ``make formal`` now runs beside
       ``make test`` in CI

Coverage
--------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Three cover points are known gaps and two cannot happen in this
       design (``dv/coverage/exclusions.txt``)
     - The gaps list the tests that tried them. A prefetch lane of a bank
       fills only when four lines of that bank's answers to one core wait in
       the crossbar, a full bank index queue drops the update itself, so the
       log writer's queue never fills, and a reset of a stream in its log
       check was hit before the issue register and the filter of recent
       fetch lines changed the timing of the tests. ``tc_retire_queue_full``
       now fills the writer's retire queue and hits the dropped retire report
   * - ``rt_top_coherence_small``, the one test of the reduced top, adds its
       coverage only when it runs. Its run time on the instrumented reduced
       top has not been measured on its own
     - Every Verilator model is instrumented, the full top included

CI
--

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - The two-core time of ``.ci/run`` has not been measured on the
       current RTL. On eight cores the run of commit ``388e1bd`` took
       1,091 s with 6,869 s of processor time. The last complete two-core
       run, on commit ``7cf1eba``, took 4,433 s with 8,116 s of processor
       time
     - A two-core run (``taskset -c 0,1``) of ``f3e6612`` was stopped after
       33 minutes with 12 of its 360 test runs done, because no time was
       left for it to finish. The earlier run of
       ``d3093fa`` took 17,852 s of processor time on a host that ran the
       same models about 2.6 times slower, and the runner's time table now
       holds the figures of the run of ``f3e6612``
   * - The streaming tests that moved to the two-bank build place their
       L1-I conflict loops in two L2 sets there, so they pass with less
       margin against the stream model than on the full top
     - They measure no target. A change of the block's timing can make one
       of them fail, as it did ``tc_svb_hit_vs_invalidate``, which then goes
       back to the full top
   * - The proofs keep a wall clock limit (1,200 s a proof), so their
       verdict can depend on the load of the machine. Test and mutant runs
       are limited by processor time, with a wall clock stop at four times
       that
     - A run that passes its limit fails; it is never counted as a pass
   * - On a machine at a load of 25 to 40, the second simulator printed an
       internal fault and started anew at a slower level in
       ``tc_maint_busy`` and ``tc_flush_all_streaming`` (before and after the
       walker write-back wait), in ``tc_error_log_capture``, and once in
       ``tc_svb_full_rate``. The slowed runs passed their processor time
       limit, and Verilator builds of the top passed the 1,800 s build limit
     - On a lighter load ``tc_maint_busy`` passes in 185 s of processor time
       in that simulator. The fault has not been reproduced on demand, and
       the runner counts such a run as failed

Mutants
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Mutants M07, M23, M27 and M85 left the table
     - Their lines were rewritten: M23 in the tag pipeline when the bank was
       retimed, M07 in the RAM row split when the shared wrappers took the
       per-row held addresses, M27, the prefetch limit compare of the
       MSHRs, when the issue decision was registered, and M85, the offset
       increment of the share lookup, when the lookup became one cycle
   * - 34 of the 48 rows drawn per module file are control lines, not half
     - Many of the small files hold control lines only

Found by probes
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - After a reset the initialization walk takes about five cycles a set,
       about 2,560 cycles at full size
     - The walker queue keeps one operation in the pipeline at a time, as
       every bank queue does since the bank was retimed. A walk step retired
       one cycle after issue halves it, but cost 54 ps on the arbitration
       path, so it was not kept
   * - In a gate-level run, the write enables of 85 macros of the two-bank
       netlist are unknown at the first clock edge while reset is held (38
       tag RAM macros a bank and the 9 writeback buffer macros)
     - The macro models ignore a write with an unknown enable, but a real
       macro may write a random word. The initialization walk rewrites every
       tag, and the writeback buffer holds no valid line after reset, so no
       state that the design reads is exposed
   * - A registered MSHR offer holds until it is taken, so a prefetch offer
       that waits for lane room keeps a newly ready demand MSHR waiting
       behind it (RV-4)
     - ``tc_demand_offer_first`` passes in both simulators, but it sees only
       the pins and cannot show the wait. The next offer is picked among the
       other entries only while one waits to be taken
   * - An MSHR freed in a cycle is offered to the tag pipeline one cycle
       later
     - The two lowest free entries are registered a cycle ahead to take the
       choice off the T2 path. Its effect on the loaded latency was not
       measured on its own
   * - An aged data head that waits only for the data slot can be passed by
       the round robin of its tier, as an aged prefetch could before the
       walker hold
     - The arbiter's own data age assertion restarts its count when the head
       is not ready, so it does not flag this. The hold that keeps an aged
       walker step back for a low head does not cover data heads
   * - A fetch waits for any queued data request of its own core to its
       line, plus one cycle after that request leaves, and no assertion
       bounds the wait if the core keeps queueing data to that line
     - The data tier's age bound of 32 cycles serves each such request, so
       the wait ends, but the bound is not checked
   * - A stream paused on a line that the L1-I still holds stays paused until
       it is replaced
     - The core never looks that line up again, so nothing releases the
       pause. This holds for the pause on skipped lines too
   * - The stream model counts a fetch in the filter of recent fetch lines
       when the core sends it, while *Interface* and *Microarchitecture*
       count it at its SVB lookup a few cycles later
     - The model's slack covers the difference. The filter's reset and its
       independence of ``STREAM_EN`` and ``LOG_SHARE`` writes are written in
       *Interface*, but *Microarchitecture* does not state them
   * - A coherence completion that answers a core waits behind ready fetches
       for up to 8 cycles (``ANSWER_AGE_LIMIT``) before it becomes urgent
     - This took the loaded 99th percentile from 21 to 19 cycles together
       with the urgent promoted prefetch. The latency of writes and
       downgrades under load has not been measured
   * - A fetch that claims a pending SVB entry whose prefetch has just
       reached its bank takes at least 17 cycles to its first beat. Such
       claims are about half of the hits at or above the loaded 99th
       percentile
     - The promotion reaches the bank 3 cycles after the request, the pick
       comes a cycle later, and the first beat reaches the pins 13 cycles
       after the pick
   * - ``rt_bank_mixed_2`` failed once in Verilator on an intermediate
       commit of the urgent promoted prefetch, with "Evict of a line whose
       only current copy is in the cluster", and its cause is not known
     - It passes at seeds 1 to 20 in both simulators on the merged RTL, and
       the commit it failed on was not kept, so it has not been reproduced
   * - ``tc_stream_coverage_callgraph`` peaks at about 5 to 6 GB in the
       second simulator, twice the figure of other full-top runs, and was
       stopped once by the out-of-memory killer on a loaded machine
     - ``.ci/run`` sizes its parallel runs at one per 4 GB, and
       ``make regress`` runs this test in that simulator too
   * - The SVB meets the slow corner in its layout by only 6.9 ps, on the
       stream engine's probe (``i_probe_addr`` to ``o_probe_hit``)
     - The probe crosses the SVB without a register, and both sides keep
       40 % of the period
   * - The prefetch queue of the stream engine stays on the path from the
       log data to the first prefetch
     - A bypass of it, when empty, made ``rt_stream_1`` and ``rt_stream_3``
       fail, because the stream unit bench's model cannot follow the changed
       order, and its gain was not measured
   * - The top-level stream model marks a stream that ends on an unwritten
       log line as not strict, so it does not yet hold the drain of the
       entries the stream holds to account, and it takes a line out of the
       recent fetch lines when the InvalidateI reaches the pins rather than
       when it enters the ordered queue
     - The unit bench's model checks the drain (``tc_stream_range_drain``).
       The top model's slack covers the difference of the InvalidateI
   * - The proof runner, when it is stopped, leaves the proofs it started
       running
     - It ends a proof's process group on that proof's time limit only
   * - The loaded latency monitor, the stream probe and the aging proof's
       harness read bank and stream engine signals by their instance names,
       and the bank's cover points bind to them in the same way
     - Renaming those signals breaks the testbench and the proof

Open review findings
--------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - RV-9 of *Design review*: *Interface* and *Microarchitecture* word the
       skip rule differently
     - ``tc_skip_rule`` passes in both simulators on the cases that
       *Interface* settles. Repeated lookups of one line, claimed entries and
       the reset of the filter are not settled there and are not tested

Simulator workarounds
---------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Concurrent assertions inside generate loops compare a signal with a
       registered copy of its previous value instead of using ``$stable`` or
       ``$past``
     - Verilator 5.052 samples ``$stable`` and ``$past`` on elements of an
       unpacked array inside a generate loop differently from the second
       simulator, and fired on lane beats that were stable at the ports. The
       rewritten checks have the same meaning

Limitations
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Where log shares overlap and the lowest-numbered share that holds a
       line no longer fits the log ways, the top-level reference model skips
       that share while the design and the stream testbench's model take it
       (*Microarchitecture*), so the two models disagree on such a line
     - Overlapping shares are outside the documented use, and no test starts
       a stream there (``tc_stream_share_bounds`` avoids the case)
   * - An uncorrectable tag error leaves the L1 copies of that line untracked
     - The presence vectors are lost with the entry. The error raises the
       interrupt so that software can act
   * - A poisoned granule with one flipped bit is logged as ``DATA_DOUBLE``
       and cannot be told apart from a good granule with three flipped bits.
       With three more flipped bits a poisoned granule can be miscorrected
     - Both give an odd syndrome of weight five or more under the nine-bit
       code. Poison survives one further flipped bit, as *Interface* states
   * - A bank counts a dropped victim notice through a small backlog, so the
       ``NOTICE_DROP`` counter can lag the drops by a few cycles, and the
       backlog saturates at 255
     - Several notices can drop in one cycle, and the event carries one
   * - A bank picks waiting victim notices lowest slot first, not oldest
       first, and the low channel of a core is ready only while both its low
       queue and its stream start queue have room
     - Notices only clear presence bits, so their order is free. A full start
       queue stalls the other, which the aging rule still bounds
   * - A pointer returned early from the tag stage queues behind earlier
       prefetch-lane beats and can arrive after the fetch data, and a fetch
       answered after a downgrade returns its pointer with the data
     - The stream engine starts a stream from whichever of the two carries
       the pointer
   * - A stream engine that gets a third pointer while one waits in its hold
       register loses one, and a pointer that finds all four streams in their
       share lookup is dropped. Both count as ``POINTER_LOST``
     - With the one-cycle share lookup the drop with all four streams in
       lookup does not occur, and it is not tested
   * - The low channel arbiter of a core lets a new stream's request pass a
       waiting log write for up to 64 cycles
     - The stream start order applies at the channel as in the bank
   * - ``tc_port_victim_bank`` turns the port's victim-bank assertion off for
       the one fetch that breaks the rule and checks the port's own flag
     - The runner fails every run in which an assertion fires. On a copy
       without the ``$assertoff`` the assertion fires
   * - The stream unit bench holds back random pointers while its model
       cannot yet tell which stream a pointer replaced (0 to 1,110 a run)
     - This keeps the model exact at the cost of some stimulus
   * - The arbiter aging proof assumes the notice and stream start queues
       stay empty and never promotes a prefetch, so the 64-cycle bound of a
       stream start passing an older entry and the urgent class of a
       promoted low head are checked in simulation only
       (``tc_stream_start_order_bank``, ``tc_stream_start_storm``,
       ``tb_pb_bank_arb``)
     - The proof's harness predates those queues
   * - The document index needs a documentation generator that understands
       ``toctree``, and the repository holds no configuration for one
     - The documents are checked one by one with docutils, which ignores the
       index
   * - A bank's event pulses are ORed across its units, so a tag and a data
       uncorrectable error in one cycle add one to ``BANK_COUNT`` event
       ``UNCORRECTABLE``, where the error log counts both
     - The error log, ``ERR_COUNT`` and ``FABRIC_ID_ERROR`` count every
       report. The bank counters count cycles in which an event is
       signalled, and this one event can come from two units at once. It was
       found by reading the bank's event merge and is not tested
