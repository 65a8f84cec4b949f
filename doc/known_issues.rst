Known issues
============

The block runs end to end without its streaming units. Every unit of the
bank, the core ports, the crossbar, the fabric interface with its writeback
buffer, the registers, the maintenance engine and the top level ``pb_l2_top``
are built. The issues below are features that *Interface* and
*Microarchitecture* specify but that are not built, not measured or not
checked yet, tests that fail, and limitations of the design. A release has all
its features and no known data corruption or hang.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - The streaming units (``pb_svb``, ``pb_stream_engine``,
       ``pb_log_writer``) are not built
     - Streaming follows the bank and the top level in the build order. Until
       it lands, ``pb_l2_top`` ties the SVB answers low, so every lookup
       misses, no stream prefetch is sent, no log line is written and retire
       reports are only counted by the core port
   * - The SVB hit latency, the coverage target and the traffic target are not
       measured
     - They need the streaming units
   * - The streaming controls (``CTRL.STREAM_EN``, ``CTRL.LOG_EN``,
       ``LOG_SHARE``) are accepted but change nothing, and the prefetch, log
       and block-ending counters stay at zero
     - The units that act on them are not built
   * - ``make pnr`` is not wired and stops with "not wired yet"
     - The layout flow has only parsed its configuration, and the layout has
       not been run on this design
   * - The full top has not been synthesized
     - The timing figures below come from one full-size bank
   * - The equivalence check of the netlist against the RTL and the
       gate-level reset check have not been run
     - No make target runs them yet. They are to be called from
       ``make pnr``
   * - Line and branch coverage, the cover points and the formal proofs are
       not in CI
     - They join CI when all units run at the top level, which needs the
       streaming units and top-level tests that run in CI

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - The full-size bank misses 450 MHz at the slow corner, with a worst
       slack of -541.9 ps and a total negative slack of -997,293 ps over
       4,480 endpoints, as measured by ``make synth`` when it synthesized
       one bank in place of the top. Now that ``pb_l2_top`` is in the full
       build, ``make synth`` synthesizes the whole top, and that run has not
       been made
     - The worst paths are the T2 decision (MSHR and tracker match,
       allocation and new row), the A-stage issue path from the queues and the
       MSHR fill requests to the tag RAM read, and the fan-out of the data RAM
       address to its 32 macros

Tests marked as known issues
----------------------------

Each test below is marked ``known-issue`` in its ``tests.txt``. It is run and
reported by ``make test``, but it is not counted and does not fail the
target. The top-level list marks a test until it has passed in both
simulators.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reason
   * - ``tc_same_line_after_fill``, and ``rt_top_coherence_1`` on some
       seeds
     - The block sends a ReadUnique of a line before the CompAck of that
       line's ReadShared has left the pins, when a store follows a shared fill
       while the fabric holds off the CompAck. The bank holds such a request
       only until the fabric interface has taken the CompAck, and the fabric
       interface holds back only a request with the same ID. *Interface*
       allows one fabric transaction per line, so this is a fault in the
       block. The values returned stay correct, and the bank test of the case
       passes
   * - ``tc_reset_alone``, ``tc_reset_mid_traffic`` and ``rt_top_reset_1``
     - After a reset of a single rising edge, concurrent assertions in the
       maintenance engine, the core port and the writeback buffer fired on
       messages that the reset cut. Every design assertion is now disabled in
       the first cycle after a reset, and these tests pass in the second
       simulator. They stay marked until they pass in Verilator too
   * - ``tc_loaded_latency``
     - The 99th percentile of demand fetch hit latency is 22 cycles against
       the target of 20 (median 10, worst 41), measured in the second
       simulator with four cores fetching at full rate and data traffic.
       Streaming is not built, so the run has no stream traffic and does not
       yet meet the conditions of the target
   * - ``tc_unloaded_latency_svb``, ``tc_svb_hit_vs_invalidate``,
       ``rt_top_streaming_1`` and ``tc_stream_coverage``
     - They need the streaming units. No response has ``streamed`` set, and
       the prefetch and log counters read zero
   * - The other top-level tests (``tc_one_core``, ``rt_top_coherence_2``,
       ``_3`` and ``_small``, ``tc_data_ops``, ``tc_cbo_ops``,
       ``tc_fetch_vs_store``, ``tc_same_line_back_to_back``,
       ``tc_unloaded_latency``, ``tc_reset_reads_outstanding``,
       ``tc_writeback_throughput``, ``tc_data_errors``, ``rt_top_errors_1``,
       ``tc_first_cycle_access``, ``rt_top_reset_2``, ``tc_registers``,
       ``tc_flush_all``)
     - They pass in the second simulator, run by hand on the listed seeds.
       They stay marked until they pass in Verilator too, whose build of the
       top has not finished inside the runner's limit
   * - Every top-level test, in ``dv/top/tests_top.txt``
     - The list is not read by ``make test`` or CI, because Verilator needs
       about 18 minutes to build the reduced top, past the runner's limit of
       600 s a test. You run it by hand with
       ``make test TEST_LISTS=dv/top/tests_top.txt``

CI
--

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - ``.ci/run`` takes far longer than its aim of ten minutes
     - Verilator builds the bank testbench in about four minutes and each
       mutant of a bank unit in about two, and every test runs in both
       simulators

Mutants
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Mutant M22 in the tag pipeline is waived
     - It grants E on a read of a line that the cluster holds in S from the
       fabric with no copy in any core. No test drives that case yet, so a
       directed bank test that makes it and checks the grant is still to be
       written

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
   * - The miss classes used for the coverage target come from a pairwise
       approximation of the study's grammar analysis
     - The reference model classes misses as the test runs, and a full grammar
       analysis of each trace is not part of the testbench
   * - The document index needs a documentation generator that understands
       ``toctree``, and the repository holds no configuration for one
     - The documents are checked one by one with docutils, which ignores the
       index
