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
| Registers and register header | Built | Unit test passes |
| Maintenance engine (initialization walk, set/way flush, log resizing) | Built | Unit test passes |
| Fabric interface and 32-line writeback buffer | Built | Unit test passes |
| Core ports and crossbar | Built | Unit tests pass |
| Bank: arbiter, tag pipeline, data pipeline, MSHRs, coherence engine, response lanes | Built | Unit tests and the bank testbench (33 tests) pass |
| Top level `pb_l2_top` | Built, lint and elaboration clean | Top-level testbench written; its tests run by hand only |
| Streamed value buffers, stream engines, log writers | Not built | None |

The protocol models (`make model`) pass: the message model in two scopes and the tag pipeline
model, each with its planted faults found.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| L2-hit fetch, bank fetch queue to first beat on the bank's lane | 6 cycles | 14 cycles at the core pins, of which the bank has 6 in the budget | `make test` (`tc_bank_hit_latency`) |
| Full-size bank, worst setup slack at the slow corner, 450 MHz | -541.9 ps | 0 ps | `make synth`, run on one bank before the top joined the full build |

The four performance targets at the core pins (SVB-hit and L2-hit latency, loaded latency,
coverage, log traffic) are not measured yet, because the streaming units are missing and the
top-level tests do not run in CI. [doc/known_issues.rst](doc/known_issues.rst) lists every
missing feature, failing test and missed target.

## Running the tests

CI runs the lint, simulation, elaboration and mutant checks with one command from the top of the
repository:

```
bash .ci/run
```

It installs the Debian packages it needs, checks every tool with `make check-tools`, runs
`make lint`, `make test`, `make elab` and `make mutants`, and ends with one line that counts the
tests plus lint, elab and mutants as one check each. It sizes the parallel runs to the machine,
with `JOBS` and `VERILATOR_JOBS` set to the number of cores. `make ci` runs lint, test and elab
without the install step. You can also run each target alone. `make test` runs every test listed
in `dv/**/tests.txt`, the top-level tests included, in both simulators. Set `TESTS` to run only
some of them and `JOBS` to change how many run at once (the default is 4):

```
make test TESTS="tb_pb_fifo tb_pb_lru" JOBS=2
```

Each line of a `tests.txt` gives the test name, the top module, the file list relative to the
top of the repository and the seed. A test that ends the line with `known-issue` is run and
reported, but it is not counted and does not fail the target. A test passes when the simulator
exits with 0 and its log holds the line `PASS <test name>` (or `PASS <top module>`) and no line
that starts with `FAIL`, holds `%Error`, `%Fatal` or `Assertion failed`, or is an error line of
the second simulator. A test that runs past 600 seconds in one simulator fails.

Verilator builds one model for each top module and file list, and every test of that pair runs
the same binary. The tests of the largest testbenches start first, because their builds take
longest. A build has its own limit of 1200 seconds. `VERILATOR_JOBS` sets the compile jobs of one
build (the default is 2) and `VERILATOR_BUILDS` how many builds run at once (the default is 2).
The generated C++ is kept in many small files, so the compile jobs share the work evenly.

Both simulators get the plusargs `+pb_ram_seed=<seed>` and `+pb_test=<test name>`, so one
testbench top can serve several tests. Both start the design from a random state drawn from the
seed. In Verilator every variable starts from a random value, and the second simulator starts
each design module that the testbench top instantiates from random two-state values.

`make mutants` runs each mutant's test in the second simulator, which builds a testbench in
seconds. `make model` runs the protocol models and `make synth` synthesizes and times the full
build at the slow corner, both outside CI. `make pnr` is not wired yet (see
[syn/README.rst](syn/README.rst)).

## Tools

The flow uses Verilator 5.052, slang and Verible as open tools, rumur for the protocol models,
and the team tools for simulation, synthesis, layout and equivalence checking. Which tool runs
each step, their versions and every command line that names them are in
[tools/README.rst](tools/README.rst) and `tools/tools.mk`.
