# Phobos-L2

## Running the tests

CI runs the lint, simulation and elaboration checks with one command from the top of the
repository:

```
make ci
```

This runs `make lint`, `make test` and `make elab` in that order and fails if any of them fails.
You can also run each target alone. `make test` runs every test listed in `dv/*/tests.txt` in
both simulators. Set `TESTS` to run only some of them and `JOBS` to change how many run at once
(the default is 4):

```
make test TESTS="tb_pb_fifo tb_pb_lru" JOBS=2
```

Each line of a `tests.txt` gives the test name, the top module, the file list relative to the
top of the repository and the seed. A test that ends the line with `known-issue` is run and
reported, but it is not counted and does not fail the target. A test passes when the simulator
exits with 0 and its log holds the line `PASS <test name>` (or `PASS <top module>`) and no line
that starts with `FAIL`, holds `%Error`, `%Fatal` or `Assertion failed`, or is an error line of
the second simulator (see `tools/README.rst`). A test that runs past
600 seconds in one simulator fails.

Both simulators get the plusargs `+pb_ram_seed=<seed>` and `+pb_test=<test name>`, so one
testbench top can serve several tests. In Verilator every variable starts from a random value
drawn from the seed. Tests that share a top module and a file list share one Verilator build.

`.ci/run` is the CI entry point. It installs missing Debian packages, checks every tool with
`make check-tools`, runs the three targets and ends with one line that counts the tests plus lint
and elab as one check each. Outputs go to `build/`, which git ignores.

## Tools

The flow uses Verilator, slang and Verible as open tools, and the team tools for simulation,
synthesis, layout and equivalence checking. Which tool runs each step, their versions and every
command line that names them are in [tools/README.rst](tools/README.rst) and `tools/tools.mk`.
`make synth` and `make pnr` are not wired yet (see [syn/README.rst](syn/README.rst)).
