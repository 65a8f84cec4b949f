Known issues
============

Every unit of the block is built and wired into ``pb_l2_top``: the banks, the
core ports and crossbar, the streaming units (SVB, stream engine and log
writer of each core), the fabric interface with its writeback buffer, the
maintenance engine and the registers. The issues below are checks that have
not run or not finished, targets that the design misses, tests that fail, and
limitations of the design. A release has all its features and no known data
corruption or hang, and it passes ``make pnr``, which this design has not yet
done.

Layout and netlist checks
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - ``make pnr`` lays out the two-bank build unit by unit, and seven of its
       ten units meet every sign-off figure. The bank has no sign-off figures:
       after clock tree synthesis it met setup and hold, and global routing
       left 2,461 tracks overflowing. The run was cut off in the repair after
       global routing, before detailed routing
     - Two attempts have run. The first, with pins on every edge, did not
       converge in global routing (126,008 tracks after 7 extra iterations).
       The second keeps the pins off the macro columns' edges on a core of
       802 um. The data RAM read paths miss after timing-driven placement
       (-505.9 ps and -699.3 ps) and are met by repair after clock tree
       synthesis. A register on the read data beside the macros, counted in
       the fetch path, is the design change that would take them out
   * - The crossbar misses hold at the fast corner by 225.2 ps (total
       -497,803.9 ps) on its outputs. Every net is routed, with no DRC
       violation, and setup is met
     - Its 35,120 pins size its core at 1.05 mm, so its clock tree is about
       1,060 ps deep at the slow corner and shorter at the fast one. The one
       source latency of its outside (1,000 ps) stands for the slow corner,
       so the outputs are short of hold at the fast corner
   * - The SVB misses setup at the slow corner by 10.1 ps (total -12.7 ps) on
       the path from ``i_kill_addr`` to ``o_deliver_valid``
     - The kill from the core port crosses the SVB without a register into
       the core port's delivery, as the lookup does, and both sides of it
       keep 40 % of the period
   * - Synthesis of the two-bank top misses by 172.9 ps (total -4,413.1 ps)
       on paths from a core port's i-side queue head through the SVB lookup
       into the SVB and the stream engine
     - The unit budgets do not time a path that crosses from one unit into
       the next without a register. These paths need a register or a shorter
       lookup in the RTL
   * - The routed bank has not been proved equal to its RTL
     - The layout has no routed netlist. The synthesized bank is proved equal
       (``make equiv PNR_UNIT=pb_bank EQUIV_ONLY=synthesized``, 781 s)
   * - At gate level ``tc_registers`` is no longer run
     - An earlier run was stopped by the out-of-memory killer at 6.7 GB.
       ``tc_reset_alone`` and ``tc_unloaded_latency`` pass (``make gatesim``)

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - The full-size top misses 450 MHz at the slow corner by 95.3 ps, with
       a total negative slack of -12,781.4 ps on 381 of the 1,000 reported
       endpoints (``make synth`` on commit ``57e0993``, which registers the
       reset). No failing endpoint starts at the reset pin or the reset
       register. The figures come from the reports of a run that ran out of
       memory after writing them and before its summary, so the target
       itself failed, and ``make synth`` has not run on the RTL with the
       victim notices. Before the reset register the worst slack was -88.5 ps
       (``51fe030``), every failing path from the reset input
     - The worst paths end in the T3 row of a bank's tag pipeline and start
       at the T2 mask of ways with an uncorrectable tag error
       (``t2_double_r``), and others end in a bank's registered stall
       (-88.8 ps) and MSHR request (-85.6 ps). The same bank alone meets the
       clock with +305.0 ps on that RTL and +129.3 ps with the victim notices
       (``make synth-bank``), because synthesis relaxes a whole clock where
       one path misses by far. These paths have not been given a register.
       Four runs with two threads were stopped by the out-of-memory killer
       during mapping, and the fifth peaked at 15.0 GB
   * - One bank meets 450 MHz with +129.3 ps (``make synth-bank``, commit
       ``79a3aa8``, with the victim notices and the stream start order;
       +305.0 ps on ``57e0993`` and +218.5 ps on ``d64084a``), but its figure
       has moved by up to 300 ps between runs of nearly the same RTL
     - The worst group ends in the tag pipeline's event outputs from T2 (28
       levels), and the layout estimate gives +24 ps on a path from the
       reservation registers through the pick to the bank's event outputs.
       Where one path misses by far, synthesis relaxes the whole clock, so a
       change off the worst path moves every group

Missed targets
--------------

Each figure is the best measured in the design as it stands.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Coverage on the RISC-V traces: with the victim notices, the skip and
       the new stream start order the SVBs serve 77.0 % of opportunity misses
       (target at least 80 %) with discards at 26.3 % of fetch misses (target
       under 30 %, now met) (``tc_stream_coverage_riscv``, seed 1, second
       simulator). Before that change the figures were 73.7 % and 39.5 %
       (39.8 % in Verilator on commit ``1c1a110``)
     - These traces recur far less than the workloads of "Temporal
       Instruction Fetch Streaming" (section 4.2). 54 to 63 % of their misses
       repeat an earlier stream, against 94 %, and the median repeating
       stream is two to three misses long. Of the discards, 54 % are blocks of
       lines that the L1-I had held, most for over 2,000 cycles, which no
       filter can see because L1-I evictions are silent, 32 % belong to
       streams replaced while paused and 12 % to streams that ran past the
       end of their sequence. The pause on skipped lines with a clear hit bit
       (RV-6) cut discards from 46.2 % and cost about two points of coverage.
       Those shares predate the victim notices, which make the L1-I
       evictions visible to the banks, so a prefetch of a line the L1-I holds
       is skipped. On the new design 12 % of the discards are lines the core
       already held when the block arrived, 64 % belong to streams replaced
       while paused and 20 % to streams that ran past the end of their
       sequence
   * - Coverage on the call-graph traces meets its target by 2.2 to 2.9
       points: 82.2 % in the second simulator and 82.9 % in Verilator
       (``tc_stream_coverage_callgraph``, ``make regress`` on ``c597932``),
       and 82.4 % and 82.8 % with the registered reset
     - The pause on skipped lines cost about 2.5 points of coverage while it
       cut discards to 27.4 % (26.8 % in Verilator)
   * - Loaded latency: the 99th percentile of demand fetch hit latency is 22
       cycles in the second simulator on commit ``79a3aa8``, with the victim
       notices, the skip and the early pointer (21 on ``9b32ad6``, 20 before
       the change, and 21 in Verilator before it), against at most 20
       (``tc_loaded_latency``, seed 1), with data traffic through the whole
       measured window. The 99.9th percentile is 27 cycles. It has not run in
       Verilator on the change
     - The new arbitration (fetches ahead of young data requests, offers
       that answer no core below demand, two heads per fetch queue, the slot
       kept for a held fetch) took the figure from 26 to 20 in both
       simulators on its own branch. The merged design offers a freed MSHR a
       cycle later and holds an aged walker step for a low head, and the
       Verilator figure moved to 21. The hits at or above the percentile wait
       a mean of about 10 cycles in the bank fetch queue, most for the data
       slot held by the operation ahead and for urgent operations that
       answer a core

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
   * - ``tc_loaded_latency``, ``tc_stream_coverage_riscv``
     - The design misses the target, as given above
   * - ``tc_stream_coverage``
     - It runs four cores on one trace in near lockstep, a stress test of
       shared pointers rather than one of the recurring-stream traces of the
       target. The newest index pointer often points at the end of another
       core's log that is not yet written
   * - ``tc_stream_coverage_callgraph``
     - With the victim notices and the skip, the bank arbiter's assertion
       that an issued operation holds during a stall failed in bank 6 at
       cycle 30,655 in the second simulator, seed 1, on commit ``9b32ad6``.
       The figures of that run meet their targets (85.9 % coverage, 16.0 %
       discards, 3.4 % log traffic). On commit ``79a3aa8``, after ``bf4a2c1``
       changed the low queue for this case, it passes in the second simulator
       (86.2 %, 16.0 %, 3.5 %) and has not yet run in Verilator
   * - The tests of the victim notices, the skip and the stream start order
       ran only on the tests the change touches
     - On commit ``79a3aa8`` the seven new top-level tests and
       ``tc_stream_replacement_generation`` pass in both simulators, and
       ``tc_unloaded_latency_svb`` in the second simulator.
       ``tc_stream_coverage_callgraph`` and ``tc_loaded_latency`` ran in the
       second simulator on ``79a3aa8``, and ``rt_top_streaming_1``,
       ``tc_log_traffic`` and ``tc_stream_coverage_riscv`` there on
       ``9b32ad6`` only. The other top-level tests have not run on the change,
       and no target test has run in Verilator on it

Planned tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Three counterexamples of the message model's notice scope are not yet
       directed tests: ``tc_notice_meets_fetch`` (a notice queued at its
       fetch's decision), ``tc_skip_claimed`` (a retry that names its victim
       again) and ``tc_stream_all_in_l1i`` (a served line with its SVB bit
       cleared and its index update dropped). *Protocol models* describes
       each
     - The design follows the rule each case broke, and the planted faults
       of the model find them. The random streaming tests and
       ``tc_victim_notice_vs_fetch``, ``tc_skip_claimed_entry_dropped`` and
       ``tc_skip_allowance`` run near them, but none forces the sequence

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
   * - Four cover points are known gaps and two cannot happen in this
       design (``dv/coverage/exclusions.txt``)
     - The gaps list the tests that tried them. A prefetch lane of a bank
       fills only when four lines of that bank's answers to one core wait in
       the crossbar, a full bank index queue drops the update itself, so the
       log writer's queue never fills, and a reset of a stream in its log
       check was hit before the issue register and the filter of recent
       fetch lines changed the timing of the tests. A dropped retire report
       was hit by ``tc_log_small_share`` until the registered reset moved the
       block's timing by a cycle, and no test fills the writer's retire queue
       on purpose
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
   * - CI has not been run whole on the final commit. Under
       ``taskset -c 0,1`` on commit ``7cf1eba`` it took 4,433 s (74 minutes)
       and 8,116 s of processor time, and under ``taskset -c 2-7`` on commit
       ``743e9b1`` 1,694 s (28 minutes) and 7,943 s, while other work used
       the rest of the machine. The first run failed coverage on the cover
       point ``c_shrink_writes_in_flight``, the second on
       ``c_retire_dropped`` and on ``tc_svb_hit_vs_invalidate``
     - ``rt_top_log_resize_1`` and ``tc_svb_hit_vs_invalidate`` run on the
       full top again. The first hits ``c_shrink_writes_in_flight`` there,
       and the second keeps its L1-I conflict loop in two L2 sets on the
       two-bank build, where the stream model's prediction failed once the
       registered reset moved the timing by a cycle. ``c_retire_dropped`` is
       listed as a known gap (see Coverage). The test step of the two-core
       run used 7,095 s (Verilator builds 2,297 s, Verilator runs 3,537 s,
       second simulator runs 1,261 s). A full-top Verilator cycle costs
       about four times a second-simulator cycle, because Verilator
       evaluates every bank each cycle, and coverage adds about 30 % to it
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

Mutants
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Mutants M07, M23 and M27 left the table
     - Their lines were rewritten: M23 in the tag pipeline when the bank was
       retimed, M07 in the RAM row split when the shared wrappers took the
       per-row held addresses, and M27, the prefetch limit compare of the
       MSHRs, when the issue decision was registered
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
   * - The stream reference model takes an SVB entry as free whenever a
       stream issues, where *Interface* says that pending and claimed
       entries are never taken and the stream waits
     - ``tc_stream_wait_lookup`` therefore does not judge the model's
       predicted blocks. The fix changes how every streaming test is judged
   * - Where *Interface* is silent, the stream model takes a choice: the
       filter counts every fetch, repeats included, when it is sent, and is
       cleared at reset but not on a change of ``STREAM_EN`` or of the
       shares; a demand fetch whose claimed entry was killed or dropped starts
       a stream; a paused stream resumes when a fetch overtook its paused
       block. The model accepts either grant of ReadShared
     - These rules are not yet written in *Interface*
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
   * - On a loaded machine, the longest top-level tests can pass the runner's
       600 s limit in the second simulator
     - ``tc_log_traffic`` and ``tc_stream_coverage_callgraph`` did at a load
       of about 25 and passed with a longer limit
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
       share lookup is dropped. No event counts either
     - The stream unit bench sends at most three pointers in four cycles, so
       the drop with all four streams in lookup is not tested
   * - A new stream's first log read leaves the engine five cycles after the
       pointer on a free channel (``tc_stream_lane_pointer``), four cycles
       later than a read sent with the pointer
     - The read waits for the share lookup, because the pointer can name a
       line that the log writer is still packing or has never written, and
       the bank reports such a line's random check bits as ``ERR_LOG_DOUBLE``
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
       stay empty, so the 64-cycle bound of a stream start passing an older
       entry is checked in simulation only (``tc_stream_start_order_bank``,
       ``tc_stream_start_storm``)
     - The proof's harness predates those queues
   * - The document index needs a documentation generator that understands
       ``toctree``, and the repository holds no configuration for one
     - The documents are checked one by one with docutils, which ignores the
       index
