# Team tool commands

TEAM_TOOLS := gatesyn laypnr poppy eqcheck

# Second simulator for make test
# Every design module of the bench starts from a random two-state value drawn from the seed.
# Its own messages end a run too, because the runner only knows the generic ones. The 200th
# error ends the run, since a failed assertion is reported every cycle and the run goes on.
POPPY_SIM := poppy sim --cache {build} --build-threads 2 --timescale 1ns/1ps -f {filelist} \
  --top {top} --seed {seed} --two-state=random:{seed} --two-state-module={dut} \
  --stop-after-errors 200 +pb_ram_seed={seed} +pb_test={name}
POPPY_FAIL := --fail-pattern '^(ERROR|FATAL):'
TEST_SIMULATORS := --simulator 'second=$(POPPY_SIM)' $(POPPY_FAIL)

# Mutants run in the simulator that builds them in seconds
MUTANT_SIMULATORS := --simulator 'second=$(POPPY_SIM)' $(POPPY_FAIL)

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
# The inner stages guide the equivalence check, and 0 leaves them out to save memory
SYNTH_STAGES ?= 1

# Run one synthesis: $(1) top, $(2) NAME=VALUE overrides, $(3) file list, $(4) constraints, $(5) output folder
synth_command = SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_RESET=$(SYNTH_RESET) \
  SYNTH_BLOCKS='$(SYNTH_BLOCKS)' SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_PATH_COUNT=$(SYNTH_PATH_COUNT) SYNTH_STAGES=$(SYNTH_STAGES) \
  gatesyn --run-record $(5)/run.json tools/synth.tcl $(1) $(3) $(4) $(5) $(2)

# Print the layout estimate of a finished synthesis from its run record: $(1) output folder
synth_estimate = $(PYTHON) -c 'import json, sys; print(json.load(open(sys.argv[1]))["native"])' $(1)/run.json

# Print the peak memory of a synthesis run in MB from its run record, also of one that failed: $(1) output folder
synth_peak_memory = $(PYTHON) -c 'import json, sys; print(json.load(open(sys.argv[1]))["volatile"]["peak_rss_mb"])' $(1)/run.json

# Layout for make pnr
# The stock flow runs the router in place of openroad, and takes the netlist of synth-small.
PNR_FLOW_TOOLS = OPENROAD_EXE=$$(command -v laypnr)

# Equivalence for make equiv: $(1) top, $(2) file list, $(3) netlist, $(4) stages of its synthesis, $(5) output folder,
# and for a piece of a design $(6) the netlist's module, $(7) NAME=VALUE overrides of the top and $(8) modules kept
# as boxes, within a time and memory limit
# The check runs in the output folder, with its inputs copied one folder below.
EQUIV_WALL ?= 3600
EQUIV_MEMORY ?= 8
equiv_command = EQ_LIBS='$(SYNTH_LIBS)' EQ_MACROS='$(MACROS)' EQ_CLOCK=i_clk EQ_WALL=$(EQUIV_WALL) EQ_MEMORY=$(EQUIV_MEMORY) \
  EQ_NET_TOP="$(6)" EQ_PARAMETERS="$(7)" EQ_BOXES="$(8)" bash tools/eqcheck.sh $(1) $(2) $(3) $(4) $(5)

# Gate-level run for make gatesim: $(1) test, $(2) netlist, $(3) build folder
# The netlist runs in four states from unknown values, with the cell models' timing checks off.
GATESIM_CELLS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) $(PLATFORM_DIR)/verilog/stdcell/empty.v
gatesim_command = poppy sim --cache $(3) --build-threads 4 --timescale 1ns/1ps -nospecify \
  -f dv/top/tb_pb_l2_gate.f $(addprefix -v ,$(GATESIM_CELLS)) $(2) --top tb_pb_l2_gate --seed 1 \
  +pb_ram_seed=1 +pb_test=$(1)
GATESIM_FAIL = ^(ERROR|FATAL):
