Phobos-L2
=========

Phobos-L2 is a 4 MiB, 16-way, eight-bank shared L2 cache for a cluster of four
RV64 cores, with temporal instruction fetch streaming. It is written in
SystemVerilog for the ASAP7 PDK at 450 MHz.

.. toctree::
   :maxdepth: 2

   interface
   registers
   microarchitecture
   protocol_models
   design_review
   test_plan
   known_issues
