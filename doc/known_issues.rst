Known issues
============

The block is not complete. The features below are specified in *Interface* and
*Microarchitecture* but are not built or not yet measured, and work lands with
them listed here. A release has all its features and no known data
corruption or hang.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Bank units (``pb_bank_arb``, ``pb_tag_pipe``, ``pb_data_pipe``,
       ``pb_mshr``, ``pb_coh``, ``pb_bank``) are not built
     - They follow the common cells in the build order
   * - Top level (``pb_core_port``, ``pb_xbar``, ``pb_fabric_if``,
       ``pb_wb_buffer``, ``pb_l2_top``) is not built
     - It needs the bank first
   * - Streaming units (``pb_svb``, ``pb_stream_engine``, ``pb_log_writer``)
       are not built
     - Streaming comes after one core runs end to end through a bank
   * - Maintenance engine (``pb_maint``) is not built
     - Registers and maintenance come last in the build order
   * - Registers RTL (``pb_regs``) is not built into a top level or tested
     - Registers and maintenance come last in the build order
   * - Bank testbench, top-level testbench, reference model and trace
       generators are not written
     - They are written from the specification as the units land
   * - Coverage, formal proofs and mutants are not in CI
     - They join CI once all units run at the top level, and a unit's
       mutants once its tests pass
   * - ``make pnr`` and ``make synth`` have not been run
     - There is no top level to synthesize or lay out
   * - None of the four targets (unloaded latency, loaded latency, coverage,
       traffic) has been measured
     - The tests that measure them need the top level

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
   * - The miss classes used for the coverage target come from a pairwise
       approximation of the study's grammar analysis
     - The reference model classes misses as the test runs, and a full grammar
       analysis of each trace is not part of the testbench
   * - The document index needs a documentation generator that understands
       ``toctree``, and the repository holds no configuration for one
     - The documents are checked one by one with docutils, which ignores the
       index
