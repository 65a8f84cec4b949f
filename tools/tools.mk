# Team tool commands

TEAM_TOOLS := gatesyn laypnr poppy eqcheck

# Second simulator for make test
# Every design module of the bench starts from a random two-state value drawn from the seed.
# Its own messages end a run too, because the runner only knows the generic ones.
POPPY_SIM := poppy sim --cache {build} --build-threads 2 --timescale 1ns/1ps -f {filelist} \
  --top {top} --seed {seed} --two-state=random:{seed} --two-state-module={dut} \
  +pb_ram_seed={seed} +pb_test={name}
POPPY_FAIL := --fail-pattern '^(ERROR|FATAL):'
TEST_SIMULATORS := --simulator 'poppy=$(POPPY_SIM)' $(POPPY_FAIL)

# Mutants run in the simulator that builds them in seconds
MUTANT_SIMULATORS := --simulator 'poppy=$(POPPY_SIM)' $(POPPY_FAIL)

# Synthesis lint for make elab
# The macro models are read as trusted sources and the macros kept as black boxes, as synthesis sees them.
ELAB_MACROS = $(addprefix --ours ,$(MACRO_SOURCES)) $(addprefix --blackbox ,$(MACROS))

# Run one elaboration: $(1) top, $(2) NAME=VALUE overrides, $(3) file list
elab_command = gatesyn lint --threads 2 --rules chip --no-latches $(ELAB_MACROS) \
  --top $(1) $$(for override in $(2); do printf -- '-G %s ' "$$override"; done) -f $(3)

# Synthesis and timing for make synth
# The script takes its libraries, excluded cells, reset and report depth from the environment.
SYNTH_THREADS ?= 2
SYNTH_PATH_COUNT ?= 1000

# Run one synthesis: $(1) top, $(2) NAME=VALUE overrides, $(3) file list, $(4) constraints, $(5) output folder
synth_command = SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_RESET=$(SYNTH_RESET) \
  SYNTH_BLOCKS='$(SYNTH_BLOCKS)' SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_PATH_COUNT=$(SYNTH_PATH_COUNT) \
  gatesyn --run-record $(5)/run.json tools/synth.tcl $(1) $(3) $(4) $(5) $(2)

# Print the layout estimate of a finished synthesis from its run record: $(1) output folder
synth_estimate = $(PYTHON) -c 'import json, sys; print(json.load(open(sys.argv[1]))["native"])' $(1)/run.json
