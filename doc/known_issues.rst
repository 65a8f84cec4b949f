Known issues
============

Every unit of the block is built and wired into ``pb_l2_top``: the banks, the
core ports and crossbar, the streaming units (SVB, stream engine and log
writer of each core), the fabric interface with its writeback buffer, the
maintenance engine and the registers. The issues below are features that
*Interface* and *Microarchitecture* specify but that are not built, not
measured or not checked yet, targets that the design misses, tests that fail,
and limitations of the design. A release has all its features and no known
data corruption or hang.

Not built or not run
--------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - ``make pnr`` is not wired and stops with "not wired yet"
     - The layout flow has only parsed its configuration, and the layout has
       not been run on this design
   * - The equivalence check of the netlist against the RTL and the
       gate-level reset check have not been run
     - No make target runs them yet. They are to be called from
       ``make pnr``
   * - Coverage is measured on every Verilator model but the full-size top
     - The reduced top runs the same units, and an instrumented build of the
       full top costs more than the reduced one. Only
       ``rt_top_coherence_small`` runs on the reduced top, so most top-level
       tests add no coverage
   * - Seven cover points of the test plan are not written, and nine written
       ones are known gaps that no run hits (``dv/coverage/exclusions.txt``)
     - The gaps are listed with their reasons in the exclusions file. Several
       are hit only by tests that run on the uninstrumented full top. A tenth
       point, a log line of an older generation reaching a reading stream,
       can no longer happen since a stream number keeps one log read in
       flight
   * - No proof is written for a single L1-D owner or for nothing lost or
       duplicated in the MSHRs and coherence trackers. The SVB and arbiter
       aging proofs are bounded, at 14 and 80 cycles
     - The MSHR environment needs merge and in-flight state that its ports do
       not show. The unbounded engine ran 15 minutes on the SVB and the
       arbiter without closing
   * - The bank's ``MSHR_FULL`` counter is checked at the top level only
       against the number of cycles counted
     - No test counts the cycles with every MSHR of a bank live on its own
   * - ``tc_stream_coverage`` runs four cores on one trace in near lockstep and
       reaches 23.4 % coverage of opportunity misses
     - The newest index pointer often points at the end of another core's log
       that is not yet written. Whether this workload belongs to the coverage
       target is open, so the test keeps the target and stays a known issue

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - The full-size top misses 450 MHz at the slow corner with a worst slack
       of -230.5 ps and a total negative slack of -44,672 ps, measured by
       ``make synth`` before the last two bank changes. The layout estimate
       meets the clock with +57 ps
     - The worst paths run inside the banks, about 45 logic levels from an
       MSHR entry through the arbiter's issue decision into the tag RAM issue
       address, with nets of 20 to 40 loads on small cells. The second attempt
       gave the top the cells' transition limit that the bank constraints
       already had (from -503.3 ps) and tried the bank as a block synthesized
       on its own (-267.4 ps, not kept). No RTL pipelining change was made
       in this attempt
   * - One full-size bank misses 450 MHz at the slow corner with a worst
       slack of -10.5 ps and a total negative slack of -25.5 ps on three
       endpoints (``make synth-bank``). The layout estimate meets the clock
       with +57 ps
     - The bank met the clock with +11.1 ps before two small changes off the
       worst path moved it to -327.1 ps. The MSHR entries now register their
       replay pick and waiting flag, which gave -10.5 ps. The remaining path
       runs from an entry's fill beats through its offer to the arbiter into
       the tag RAM issue address. Taking the MSHR offer one cycle ahead is the
       next step

Missed targets
--------------

Each figure is the best measured in the design as it stands, after two
attempts to meet the target.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Loaded latency: the 99th percentile of demand fetch hit latency is 23
       cycles against at most 20 (``tc_loaded_latency``, seed 1, second
       simulator; median 11, worst 40)
     - In the bank the 99th percentile from the fetch queue to beat 0 is 16
       cycles against 7 unloaded. Fetch heads wait mostly for the data slot
       taken by the operation ahead, then for other demand and for coherence
       completions in the urgent class. Raising fetch above data within the
       demand class, lowering completions that carry no answer, and a second
       head per fetch queue are the next steps, and each needs timing margin
       on the arbitration path first
   * - Coverage and discards on the recurring-stream traces: on the call-graph
       traces the SVBs serve 81.4 % of opportunity misses (target at least
       80 %) with discards at 31.0 % of fetch misses (target under 30 %); on
       the RISC-V traces 64.7 % with 56.1 % discards
       (``tc_stream_coverage_callgraph`` and ``tc_stream_coverage_riscv``,
       seed 1, second simulator)
     - Most replaced streams were paused on a clear hit bit, and the first
       blocks of a new stream usually come after the core has fetched them
       (16 % of first blocks are used, against 80 % from the ninth block on).
       Next-line fetches that reach the bank just before the stream prefetches
       the same line make further discards. Two policy changes (replacement
       order preferring a stream that already holds the miss, and a filter of
       recent misses) were measured and not kept, because neither met the
       targets. Meeting them needs a change of the pause rule or of the first
       blocks of a stream, which changes *Interface*, section Streams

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
   * - ``tc_loaded_latency``, ``tc_stream_coverage_callgraph``,
       ``tc_stream_coverage_riscv``, ``tc_stream_coverage``
     - The design misses the target, as given above. ``tc_log_traffic``
       meets its own target (6.1 % log traffic)

CI
--

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - ``.ci/run`` took 39 minutes on an eight-core machine with coverage,
       the proofs and the mutants, against an aim of half an hour
     - Verilator builds the full top testbench in about 6 to 9 minutes alone
       since its C++ files were made fewer and larger and compiled at
       ``-O1``. In a CI run beside the other builds and the second
       simulator's runs it took 1,040 s, close to the runner's build limit of
       1,200 s, and the instrumented reduced top took 930 s

Mutants
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Mutant M23 left the table
     - Its line in the tag pipeline is gone since the bank was retimed
   * - Mutant M07 left the table
     - Its line in the RAM row split is gone since the shared wrappers took
       the per-row held addresses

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
   * - A single bit flip in a poisoned 64-bit granule can decode as a
       correctable error and lose the poison, at 16 of the 72 bit positions.
       Two flipped data bits of a good granule can also alias to the poison
       syndrome and read back as poisoned
     - The 8-bit SECDED code marks poison with one reserved syndrome. A flip
       at 16 of the positions moves that syndrome onto the syndrome of a
       correctable single-bit error, and the sum of two data-bit syndromes
       can equal it
   * - An uncorrectable tag error leaves the L1 copies of that line untracked
     - The presence vectors are lost with the entry. The error raises the
       interrupt so that software can act
   * - The document index needs a documentation generator that understands
       ``toctree``, and the repository holds no configuration for one
     - The documents are checked one by one with docutils, which ignores the
       index
