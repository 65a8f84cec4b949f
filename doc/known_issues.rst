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
   * - Line and branch coverage, the cover points and the formal proofs are
       not in CI
     - Every unit now runs at the top level, so they are due next. No
       coverage target or proof has been run on the design
   * - The maintenance engine is not tested at the top level under streaming
       traffic: Cbo operations from every core racing stores, fetches and
       external snoops, set/way flush of a range and of the whole cache with
       streams active, and log grow while cores log and stream
     - ``tc_cbo_ops``, ``tc_flush_all`` and ``tc_stale_pointer_resize`` cover
       part of it. The rest is not written
   * - The core model and the reference model do not yet follow the rule of
       *Interface* for a second snoop of a line whose WriteBack is
       outstanding (answered without data)
     - The rule was settled in the specification after the models were
       written, and no test makes the case
   * - ``tc_stream_coverage`` runs four cores on one trace in near lockstep and
       reaches 21.1 % coverage of opportunity misses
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
       of -503.3 ps and a total negative slack of -230,044 ps, measured by
       ``make synth``. The layout estimate misses by 28 ps. One bank alone
       meets the clock with +17.3 ps (``make synth-bank``)
     - The worst paths run inside the banks, from an MSHR entry's kind through
       the lane reservation and the A-stage issue into the tag RAM row address
       registers. The same paths close when the bank is synthesized alone, so
       the difference comes from how synthesis treats the larger design. Two
       attempts were made on the bank's timing, and further changes on this
       path moved the slack by tens to hundreds of picoseconds either way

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
       traces the SVBs serve 82.4 % of opportunity misses (target at least
       80 %) with discards at 30.7 % of fetch misses (target under 30 %); on
       the RISC-V traces 64.5 % with 56.3 % discards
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
       meets its own target (6.2 % log traffic)
   * - ``rt_top_errors_1``
     - The test flips one bit of each data RAM row to make correctable
       errors, and at seed 1 it now flips bit 0 of granules that hold
       poisoned data. Both simulators then return the granule with two bits
       changed and the poison lost, which is the limitation of the poison code
       given below. The test has to keep its flips off poisoned granules, or
       the code has to change
   * - ``tc_stale_pointer_wrap``
     - In Verilator a stream on a stale pointer issued one prefetch where the
       test expects none. It passes in the second simulator. Not analysed yet
   * - ``rt_top_streaming_1`` to ``_3`` and ``tc_log_traffic``
     - They pass in the second simulator. In Verilator the trace reader did
       not read a line without a count, which is now fixed, and they have not
       been run in Verilator since
   * - ``rt_stream_5`` (stream unit bench, seed 13)
     - In Verilator the stream engine counts a skip for line 2000000a41 at
       cycle 7857, which the SVB no longer held in any state but killed, so
       the line is never prefetched. It passes in the second simulator

CI
--

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - ``.ci/run`` took about 30 minutes on an eight-core machine, past its
       aim of ten
     - Verilator builds the full top testbench in about 15 minutes with eight
       compile jobs and the reduced top in about 10, and every test runs in
       both simulators

Mutants
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Mutant M38 in the log writer is waived
     - It changes the writer only while as many lines wait for their
       acknowledgment as the share holds less one, or for a share of one line.
       No top-level test holds acknowledgments back that long or programs a
       one-line share, so a directed test of small shares is still to be
       written
   * - Mutant M23 left the table
     - Its line in the tag pipeline is gone since the bank was retimed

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
   * - ``pb_tag_ram`` and ``pb_data_ram`` tile their macros themselves, with
       a register for the address of each macro row
     - Synthesis needs those registers to meet the clock, and the shared RAM
       wrappers have no option for them yet. The tiling is repeated there
       until the wrappers take it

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
