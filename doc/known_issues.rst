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
   * - The two-bank build has not been placed or routed, so ``make pnr`` has
       no sign-off figures for it
     - ``make synth-small`` gives 925,849 cells and 181 macros. The one run
       of ``make pnr`` on it was stopped by the out-of-memory killer in macro
       placement, on a machine shared with other jobs, and it was not run
       again. ``make pnr PNR_UNIT=pb_fabric_if`` lays out one unit from the
       same configuration and constraints and meets every sign-off figure
   * - The equivalence check of the two-bank synthesized netlist did not
       decide within its limit of 3,600 s, which counts as a failure. The
       routed two-bank netlist and the full-size netlist have not been checked
     - The check has to be split into each bank and the top around the banks.
       Both netlists of ``pb_fabric_if`` are proved equal to the RTL
       (``make equiv PNR_UNIT=pb_fabric_if``)
   * - At gate level only ``tc_reset_alone`` has run to the end
       (``make gatesim``). ``tc_registers`` stopped on an internal fault of the
       simulator followed by an out-of-memory kill, and
       ``tc_unloaded_latency`` was not completed
     - The two-bank netlist runs with the PDK's cell models, which take over
       6 GiB. Tests that reach the macros by their RTL paths (error
       injection) cannot run on a netlist
   * - Every input port's minimum delay of 50 ps sits against a clock tree of
       about 270 ps, so every path from an input to a register needs hold
       buffers after clock tree synthesis
     - ``pb_fabric_if`` took about 12,500 hold buffers for 17,783 synthesized
       cells. The constraints do not yet model the clock latency of the
       launching side, and the hold repair of ``syn/hold_repair.tcl`` allows
       60 % more buffers to make up for it

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - The full-size top misses 450 MHz at the slow corner with a worst slack
       of -256.2 ps and a total negative slack of -159,515 ps (``make
       synth``). The layout estimate misses by 10 ps
     - 996 of the 1,000 worst endpoints end in the T3 row of a bank's tag
       pipeline, on paths from the T3 allocation through the choice of a free
       MSHR and the T2 decision, which meet the clock with +52.6 ps in the
       bank synthesized alone. Before the issue register the top missed by
       230.5 ps. Choosing the free MSHR a cycle ahead cleared this group in
       the bank but failed on paths through the stall into the pick, so the
       stall has to be taken a cycle ahead as well
   * - One bank meets 450 MHz with +52.6 ps (``make synth-bank``), but the
       margin is thin. A change off the worst path moved it to -79.5 ps
     - Three groups of paths are still above 30 logic levels: the T3
       allocation through the choice of a free MSHR and the T2 decision into
       the T3 row, a queue head through the pick into the issue register, and
       T1 into the T2 victim. Taking the tag pipeline's stall one cycle ahead
       is the next step

Missed targets
--------------

Each figure is the best measured in the design as it stands.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Loaded latency: the 99th percentile of demand fetch hit latency is 23
       cycles against at most 20 (``tc_loaded_latency``, seed 1, both
       simulators). The issue register added one cycle to every bank access,
       and the filter of recent fetch lines took some prefetches off the
       banks
     - The test prints where the slowest hits wait. Measured before the
       issue register, the hits at or above the 99th percentile waited a mean
       of 17.9 cycles in the bank fetch queue against 1 unloaded, mostly for
       the data slot taken by the operation ahead (6.6), behind their own
       queue's head (4.0), for urgent operations that answer a core (2.7) and
       for demand data (2.0). With the waits of each arbitration change taken
       out, the percentile is at best 21 with fetch ahead of data, 22 with two
       fetch heads per queue, 23 with either of the other two changes and 19
       with all four. No arbitration change has been built yet
   * - Coverage and discards on the RISC-V traces: the SVBs serve 75.9 % of
       opportunity misses (target at least 80 %) with discards at 46.2 % of
       fetch misses (target under 30 %) (``tc_stream_coverage_riscv``, seed 1,
       second simulator, 75.7 % and 46.1 % in Verilator)
     - These traces recur far less than the workloads of "Temporal
       Instruction Fetch Streaming" (section 4.2). 54 to 63 % of their misses
       repeat an earlier stream, against 94 %, and the median repeating
       stream is two to three misses long. Of the discards, 55 % are blocks of
       lines that the L1-I had held, most for over 2,000 cycles, which no
       filter can see because L1-I evictions are silent, and 31 % belong to
       streams replaced while paused. The filter of recent fetch lines raised
       coverage from 64.7 % and cut discards from 56.1 %. A first log read
       sent as the pointer arrives gave 77.4 % and 45.4 % in the second
       simulator, before the issue register, and was not kept
   * - Discards on the call-graph traces meet the target by a small margin:
       29.7 % of fetch misses in the second simulator and 29.4 % in Verilator,
       against under 30 % (``tc_stream_coverage_callgraph``)
     - A small change of timing can move the figure across the target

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
     - The design misses the target, as given above.
       ``tc_stream_coverage_riscv`` also reports, in the second simulator
       only, a fetch of line 300e5e of core 2 that came back streamed
       although the reference model finds no stream that could have
       prefetched it. The report predates the filter of recent fetch lines
       and has not been explained
   * - ``tc_stream_coverage``
     - It runs four cores on one trace in near lockstep, a stress test of
       shared pointers rather than one of the recurring-stream traces of the
       target, and reaches 27.0 % coverage of opportunity misses. The newest
       index pointer often points at the end of another core's log that is
       not yet written
   * - ``tc_claimed_entry_accounting``
     - In Verilator, core 0's fetches of the first lines after the head of
       its training pass (lines 102800, 102a00 and 102c00) are not streamed,
       where the test expects every fetch of that pass after the first to be
       streamed. It passed in the second simulator before the issue register
       and the filter of recent fetch lines were merged, and has not been
       looked into since

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - ``pb_bank_arb_aging`` fails ``make formal``: the proof to depth 80
       does not finish within the limit of 1,200 s since the issue register
     - Depth 76 is reached in about 270 s, and depth 77 did not finish in
       the next 17 minutes. The unbounded engine ran 30 minutes without
       closing. Before the issue register the proof took 222 s. The aging
       checker in the arbiter's unit testbench passes in both simulators
   * - The MSHR proof allocates into two of the eight entries, takes one
       request at a time and leaves out victim writebacks, Cbo and
       maintenance work. The owner proof decides one operation a cycle on one
       set with one way and one MSHR, without the tag pipeline's interlock
       and forwarding, Cbo operations or walker steps, and starts registers
       without a reset at zero. The SVB, arbiter aging and victim proofs are
       bounded, at 14, 80 and 16 cycles
     - The unbounded engine ran 10 minutes on eight MSHR entries and 15
       minutes on the SVB and the arbiter without closing, and does not close
       on the tag pipeline's rows
   * - A failing owner or victim proof ends in ERROR without a trace
     - The witness conversion of SymbiYosys stops on these models after the
       engine reports the failing assertion and cycle. The runner counts the
       ERROR as a failure

Coverage
--------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Six cover points are known gaps and two cannot happen in this design
       (``dv/coverage/exclusions.txt``)
     - The gaps list the tests that tried them. A fetch or prefetch lane of a
       bank fills only when four lines of that bank's answers to one core
       wait in the crossbar, and a full bank index queue drops the update
       itself, so the log writer's queue never fills. A reset of a stream in
       its log check or while paused, and a dropped retire report, were hit
       before the issue register and the filter of recent fetch lines
       changed the timing of the tests, and no directed test reaches them yet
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
   * - The last ``.ci/run`` took 75 minutes on an eight-core machine,
       against an aim of half an hour
     - The test step took about 50 minutes. Most of its processor time goes
       to the top-level tests in the second simulator, and the full top's
       instrumented Verilator build took 797 s. The formal step waits
       1,200 s for the aging proof to run out of time. Full-size synthesis
       ran beside the first half of the run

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
       behind it
     - The next offer is picked among the other entries only while one
       waits to be taken. The prefetch and maintenance limits also count an
       MSHR freed in a cycle as taken for one more cycle
   * - ``tc_loaded_latency`` issues its data traffic for the first 10,815 of
       its 25,000 measured cycles, so the later part of its window carries
       fetch and streaming traffic alone
     - Every slow bank hit falls in the part with data traffic. A load with
       data traffic through the whole window would be heavier and is the
       next change of the test
   * - The loaded latency monitor and the stream probe of the top-level
       testbench read bank and stream engine signals by their instance
       names, and the bank's cover points bind to them in the same way
     - Renaming those signals breaks the testbench. The loaded latency
       monitor watches the registered issue stage, so its split of queue and
       pipeline time is one cycle off since the issue register

Open review findings
--------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - A stream skips a logged line with a clear hit bit that another stream
       already holds in the SVB, and does not pause there (RV-6 in *Design
       review*), which bends the rule that a stream pauses at the first entry
       whose hit bit is clear
     - The fix, a pause on such an entry unless the line is among the recent
       fetch lines, changes *Interface*, section Streams, and the reference
       model, and has not been made
   * - RV-4, RV-7, RV-8 and RV-9 of *Design review*: a waiting prefetch MSHR
       offer holds back a ready demand MSHR, the filter keeps a line that an
       InvalidateI removed from the L1-I, a stream can allocate a line that
       the core fetched while the stream waited for an SVB entry, and the two
       documents word the skip rule differently
     - Each costs a covered miss or a discard, never data. None has been
       fixed yet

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
   * - The document index needs a documentation generator that understands
       ``toctree``, and the repository holds no configuration for one
     - The documents are checked one by one with docutils, which ignores the
       index
