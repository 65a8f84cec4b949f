# Phobos-L2

Phobos-L2 is the shared L2 cache of one cluster of four RV64 cores: 4 MiB in eight banks of
16 ways with 64-byte lines, inclusive of every L1-I, L1-D and streamed value buffer (SVB), with
64 fabric MSHRs and temporal instruction fetch streaming. Each core's retired instruction misses
are logged in reserved L2 ways, every L2 tag keeps a pointer to the latest log entry of its
line, and per-core SVBs replay those logs ahead of the fetch unit. It is written in
SystemVerilog for ASAP7 at 450 MHz with one clock and one synchronous active-low reset.

```
            core 0        core 1        core 2        core 3
              |             |             |             |
        +-----------+ +-----------+ +-----------+ +-----------+
        | core port | | core port | | core port | | core port |   credits, SVB lookup,
        |  (+SVB)   | |  (+SVB)   | |  (+SVB)   | |  (+SVB)   |   ordered i-side queue
        +-----------+ +-----------+ +-----------+ +-----------+
              |             |             |             |
        +-------------------------------------------------------+
        |  crossbar: requests by address interleave, three      |
        |  ordered response lanes per bank and core             |
        +-------------------------------------------------------+
           |        |        |        |        |        |   ...  eight banks
        +------+ +------+ +------+ +------+ +------+ +------+
        | bank | | bank | | bank | | bank | | bank | | bank |   arbiter, tag pipeline,
        +------+ +------+ +------+ +------+ +------+ +------+   data pipeline, 8 MSHRs,
           |        |        |        |        |        |       coherence trackers
        +-------------------------------------------------------+
        |  fabric interface and 32-line writeback buffer        |
        +-------------------------------------------------------+
                                   |
                                 fabric            APB -- registers, maintenance engine
```

## Documents

| Document | Contents |
|---|---|
| [doc/interface.rst](doc/interface.rst) | Every port, message, handshake, ordering rule and outcome of colliding requests |
| [doc/registers.rst](doc/registers.rst) | The register map and how software drives the block; `sw/pb_l2_regs.h` is the C header |
| [doc/microarchitecture.rst](doc/microarchitecture.rst) | Units, pipelines with cycle numbers, queues, reservations, state machines |
| [doc/protocol_models.rst](doc/protocol_models.rst) | The Murphi models of the protocol and of the tag pipeline, their results and counterexamples |
| [doc/design_review.rst](doc/design_review.rst) | Faults found in the plan, their fixes and the tests that cover them |
| [doc/test_plan.rst](doc/test_plan.rst) | Testbenches, directed and random tests, measured targets |
| [doc/known_issues.rst](doc/known_issues.rst) | What is not built, not measured or failing |

## State of the design

| Unit | RTL | Tests in CI |
|---|---|---|
| Common cells (FIFO, round-robin arbiter, LRU, SECDED with poison, RAM wrappers and macro models) | Built | Unit tests pass |
| Registers and register header, with core, bank and fabric interface counters | Built | Unit test passes; error log, interrupt and counters tested at the top |
| Maintenance engine (initialization walk, set/way flush, log resizing) | Built | Unit test passes; Cbo races, flushes and log resizing under streaming tested at the top, and a flushing command ends only after the fabric has completed its own write-backs and those the block held when it was accepted (`tc_flush_done_after_writeback`, `tc_flush_done_held_writeback`) |
| Fabric interface and 32-line writeback buffer | Built | Unit test passes |
| Core ports and crossbar, with the L1-I victim of each fetch and the notice-only transfer of an SVB hit | Built | Unit tests pass |
| Bank: input queues (`pb_bank_sources`) and their candidate ops (`pb_bank_candidates`), a start queue per core for new streams (`pb_bank_low_order`), the L1-I victim notice queue, an arbiter with a registered issue stage, two demand tiers, two heads per fetch queue and an urgent class for a promoted prefetch, tag pipeline with a registered stall and the prefetch skip, data pipeline, MSHRs, coherence engine, response lanes | Built | Unit tests and the bank testbench pass |
| Streaming: SVB with the skipped ending, stream engine with its filter of recent fetch lines, paused-first replacement, a one-cycle share lookup that sends a new stream's first log read in the pointer's cycle and a count of lost pointers, and log writer of each core | Built and wired at the top | The unit testbenches of the SVB, stream engine and low channel arbiter pass; top-level streaming tests listed below |
| Top level `pb_l2_top`, with the reset pin registered once behind its own cell (`pb_reset_reg`) | Built | Top-level testbench: every test in Verilator under `make test`, the latency, reset and random-mix tests also in the second simulator, and every test in both under `make regress` |
| Proofs at small sizes: lane and FIFO order, SVB block endings, arbiter aging, MSHR waiters and lines, single L1-D owner, victim under a tracker | Written | `make formal` passes all seven, the arbiter aging proof unbounded by k-induction (36 s) |

Temporal streaming runs end to end: a core's retired misses are logged into its share of the log
ways, index updates set each line's pointer, a later demand miss starts a stream from the pointer,
the stream checks the log line and prefetches the following blocks four ahead, skipping lines the
core has just fetched, and the next fetches hit the SVB. Each fetch names the line its L1-I gives
up, the banks clear that core's L1-I presence bit, and a prefetch of a line the core's L1-I still
holds is answered with a skip and reads no data. Data granules carry a nine-bit Hsiao code,
so poison survives one further flipped bit. [doc/known_issues.rst](doc/known_issues.rst) lists
every check that has not run, failing test and missed target. The protocol models (`make model`)
pass: the message model in two scopes and the tag pipeline model, each with its planted faults
found.

`make synth` meets 450 MHz on the full-size top with 35.5 ps to spare (commit `fb25c90`), and
`make pnr` lays out every unit of the two-bank build, two at a time, to every net routed, no router
DRC violation and no negative setup or hold slack at the slow and fast corners, the bank included
(nine units laid out by `make pnr` on commit `fb25c90` and the bank by `make pnr PNR_UNIT=pb_bank`
on `28e708f`, which adds only the bank's pin group; see *Constraints and layout*, section Results). `make equiv` proves the synthesized and routed netlists of the nine other
units equal to their RTL, and the bank's proof has not been run on this RTL. This is not yet a release: `make regress` and `make
gatesim` have not been run on this RTL, and the RISC-V traces miss their coverage target (78.5 % in
Verilator and 78.0 % in the second simulator, against 80 %). `.ci/run` passes on eight cores in 2,245 s, 223 passed and 0 failed (commit `28e708f`).

## Measured results

The latency and streaming figures come from the top-level tests at seed 1, which print them as
`FIGURE` lines, and each names the commit it was measured on. The Verilator figures come from the
last `.ci/run`. The last `make regress`, on commit `c597932` before the registered reset, ran every
test in both simulators on two cores (`taskset -c 0,1`) in 4,758 s: 163 passed, 0 failed, and the
three known-issue tests failed as listed. CI time is given for the last runs of `.ci/run`, each
with the cores it ran on.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| SVB-hit fetch, request to first beat at the core pins, unloaded | 4 cycles | 4 cycles | `make test` (`tc_unloaded_latency_svb`) |
| SVB hits fetched back to back, cycles per line at the core pins | 2.00 | one line every two cycles | `make test` (`tc_svb_full_rate`) |
| L2-hit fetch, request to first beat at the core pins, unloaded | 11 cycles | 14 cycles | `make test` (`tc_unloaded_latency`) |
| L2-hit fetch, bank fetch queue to first beat on the bank's lane | 8 cycles | part of the 14-cycle budget above | `make test` (`tc_bank_hit_latency`) |
| 99th-percentile demand fetch hit latency, four cores streaming with data traffic through the whole window | 19 cycles in both simulators, 99.9th percentile 24 in the second simulator and 22 in Verilator (`e06ad79`) | at most 20 cycles | `make test` (`tc_loaded_latency`) |
| Opportunity misses served by the SVBs, call-graph traces | 86.0 % in Verilator and 86.5 % in the second simulator (`e06ad79`) | at least 80 % | `make test` (`tc_stream_coverage_callgraph`) |
| Discards, call-graph traces | 15.1 % of fetch misses in Verilator and 15.7 % in the second simulator (`e06ad79`) | under 30 % | `make test` (`tc_stream_coverage_callgraph`) |
| Opportunity misses served by the SVBs, RISC-V traces | 78.5 % in Verilator and 78.0 % in the second simulator (`e06ad79`) (missed) | at least 80 % | `make test` (`tc_stream_coverage_riscv`) |
| Discards, RISC-V traces | 26.4 % of fetch misses in Verilator and 27.3 % in the second simulator (`e06ad79`) | under 30 % | `make test` (`tc_stream_coverage_riscv`) |
| Log reads and writes against fetch traffic | 3.4 % (call graph), 10.4 % (RISC-V), 5.5 % (mixed), second simulator on `e06ad79` | under 25 % | `make test` (`tc_stream_coverage_callgraph`, `tc_stream_coverage_riscv`, `tc_log_traffic`) |
| One full-size bank, worst setup slack at the slow corner, 450 MHz | +8.5 ps, total 0 ps, commit `fb25c90`, peak memory 1.8 GB | 0 ps or more | `make synth-bank` |
| Full-size top, worst setup slack at the slow corner, 450 MHz | +35.5 ps, total 0 ps, commit `fb25c90`, each bank built as a block of its own, peak memory 3.0 GB | 0 ps or more | `make synth` |
| Two-bank top, worst setup slack at the slow corner, 450 MHz | -120.1 ps, total -736.0 ps, commit `ebc3b63`, peak memory 5.4 GB (missed); not run on the current RTL | 0 ps or more | `make synth-small` |
| Units of the two-bank build, routed, setup and hold slack at both corners | Every unit meets every figure, the bank with +87.1 ps of setup slack at the slow corner and the low channel arbiter, the tightest, with +3.4 ps; every net routed and no DRC violation in each (`fb25c90`, the bank `28e708f`); see *Constraints and layout*, section Results | 0 ps or more, all nets routed, no DRC | `make pnr` |
| Netlists equal to the RTL | synthesized and routed netlists of the core port, SVB, stream engine, log writer, low channel arbiter, crossbar, fabric interface, maintenance engine and registers equal (`fb25c90`, the layouts of `make pnr`); the bank's netlists not run on this RTL (the synthesized bank equal on `b85ae1d`) | equal | `make equiv` |
| Gate-level netlist leaves reset with every control output known | `tc_reset_alone` and `tc_unloaded_latency` pass on the two-bank netlist of commit `410f3b4`, before the registered reset, every control output known after reset | every listed test | `make gatesim` |
| Line and branch coverage of the RTL, every model, the full top included | 99.5 % of lines, 98.9 % of branches (`388e1bd`) | 90 % | `make coverage` |
| Cover points of the test plan | 153 of 156 hit, the other 3 listed with their reasons (`388e1bd`) | every point | `make coverage` |
| Mutants killed | 85 of 87 killed, M11 proved equivalent, M91 waived (`388e1bd`) | every row, at most two waived | `make mutants` |
| `.ci/run` on two cores (`taskset -c 0,1`) | 4,433 s wall, 8,116 s processor time, commit `7cf1eba`; not measured on `388e1bd`, whose eight-core run took 6,869 s of processor time (see the known issues) | within 100 minutes | `.ci/run` |
| `.ci/run` on eight cores | 1,091 s wall, 6,869 s processor time, commit `388e1bd`, 219 passed, 0 failed | within 30 minutes on eight | `.ci/run` |

The traces come from two sources kept in `dv/cases`: a call-graph generator with hammocks, traps
and detours, and three C programs (a query loop, a request dispatcher and an interpreter) built
with gcc-riscv64-unknown-elf and run in QEMU's user-mode riscv64 emulator, whose execution log is
turned into fetch-line traces. The requirements name Spike for this step, but Debian does not
package it, so the nearest packaged simulator with a log of executed instructions is used. The
tests read the committed traces, and `dv/cases/README.rst` gives the commands that remake them.
The RISC-V traces recur far less than the workloads of "Temporal Instruction Fetch Streaming"
(section 4.2): 54 to 63 % of their misses repeat an earlier stream, against 94 %, and the tests
print this beside their figures.

## Running the tests

CI runs the lint, simulation, coverage, elaboration, proof and mutant checks with one command from
the top of the repository:

```
bash .ci/run
```

It installs the Debian packages it lacks, updating the package lists only then, checks every tool
with `make check-tools`, and starts `make formal`, and `make lint` followed by `make elab`, in the
background. It then runs `make test`, `make coverage` and `make mutants` in turn, prints the logs of
the background targets, prints its wall time and processor time, and ends with one line that counts
the tests plus lint, coverage, elab, formal and mutants as one check each. It sizes the parallel
runs to the machine: `JOBS` is the number of cores or one run per 4 GB of memory, whichever is
less, because a run of the full top in the second simulator takes up to 3 GB, `VERILATOR_JOBS` is
the number of cores up to four, and `FORMAL_JOBS` the number of cores.
`make ci` runs lint, test, coverage, elab and formal without the install step. You can also run
each target alone.

`make test` runs every test listed in `dv/**/tests.txt`. Every unit test, and the top-level tests
that measure the unloaded latencies, reset the block or run the random mix, run in both
simulators. The other top-level tests, the streaming and loaded-latency target tests among them,
are marked `regress` in `dv/top/tests.txt` and run in Verilator alone, whose instrumented model
also gives their coverage. `make regress` runs every listed test in both
simulators, and a release passes it. Set `TESTS` to run only some tests (a test named this way runs
in both simulators) and `JOBS` to change how many run at once (the default is 4):

```
make test TESTS="tb_pb_fifo tb_pb_lru" JOBS=2
```

Each line of a `tests.txt` gives the test name, the top module, the file list relative to the
top of the repository and the seed, and may end with the marks `known-issue` and `regress`. A
`known-issue` test is run and reported, but it is not counted and does not fail the target. A test
passes when the simulator exits with 0 and its log holds the line `PASS <test name>` (or
`PASS <top module>`) and no line that starts with `FAIL`, holds `%Error`, `%Fatal` or
`Assertion failed`, or is an error line of the second simulator. A test that takes more than 1200 s of
processor time in one simulator fails (`TEST_TIMEOUT`), and so does one that runs four times that
long on the clock. The limit counts processor time because on two cores the runs start at low
priority beside the Verilator builds and get little of the CPU until those end.

The top-level tests that measure no target and do not depend on the full geometry run on the
two-bank build (`dv/top/tb_pb_l2_small.f`), whose Verilator model evaluates a quarter of the banks
each cycle. The tests whose lines, sets or log shares are laid out for the full size, the target
tests and a few of the random and reset tests run on the full top.

Verilator builds one model for each top module and file list, and every test of that pair runs
the same binary. The runs start in order of their processor time in `dv/test_times.txt`, longest
first, and the model whose build and longest run take longest is built first. A run without a
figure takes the mean of its testbench's runs. Every `make test` writes the new figures to
`build/test/times.txt`, which you can copy over `dv/test_times.txt` after a full run. Verilator
writes the C++ in files of up to 120,000 statements, because every file of the full top costs
several seconds of compiler time of its own. A build has its own limit of 1800 seconds
(`BUILD_TIMEOUT`, 3600 in CI). `VERILATOR_JOBS` sets the compile jobs of one build (the default
is 2) and `VERILATOR_BUILDS` how many builds run at once (the default is 2). Every build and run
stays in the runner's session, and the simulation runs have a lower priority than the builds. The
Verilator runs of a newly built model start ahead of the second simulator's queued runs. Only
Verilator's runtime library goes through the compiler cache.

Both simulators get the plusargs `+pb_ram_seed=<seed>` and `+pb_test=<test name>`, so one
testbench top can serve several tests. Both start the design from a random state drawn from the
seed. In Verilator every variable starts from a random value, and the second simulator starts
each design module that the testbench top instantiates from random two-state values.

`make coverage` merges the line, branch and cover point coverage of every test of an
instrumented model (every Verilator model is instrumented, the full-size top included) and fails below 90 % or on a
cover point that no run hits and that `dv/coverage/exclusions.txt` does not list. Set
`COVERAGE_REUSE=build/test` after `make test` to take the coverage files of its passing runs
instead of running them again, as CI does. `make formal` runs the proofs in `dv/formal`, each
also checked as a concurrent assertion in its unit's testbench (see *Test plan*, section Formal
proofs). `make mutants` runs each mutant's test in the second simulator, which builds a testbench
in seconds. `make model` runs the protocol models and `make synth` synthesizes and times the full
build at the slow corner, both outside CI. Also outside CI, `make pnr` lays out the two-bank build
unit by unit, two units at a time, under the stock OpenROAD flow, from one configuration and one
constraints file (`PNR_UNIT=<module>` lays out one unit), `make equiv` proves each unit's synthesized and routed netlists equal to its
RTL, and `make gatesim` runs the synthesized two-bank netlist from unknown values through reset and
two top-level tests. [syn/README.rst](syn/README.rst) describes them.

## Tools

The flow uses Verilator 5.052, slang and Verible as open tools, rumur for the protocol models,
and the team tools for simulation, synthesis, layout and equivalence checking. Which tool runs
each step, their versions and every command line that names them are in
[tools/README.rst](tools/README.rst) and `tools/tools.mk`.
