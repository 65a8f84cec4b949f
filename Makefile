# Phobos-L2 flow

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.ONESHELL:
.DEFAULT_GOAL := help
MAKEFLAGS += --no-builtin-rules --no-print-directory

# Builds and sources
BUILDS := full small
FILELIST_full := rtl/pb_l2_full.f
FILELIST_small := rtl/pb_l2_small.f
MACRO_DIR := dv/macros
MACRO_FILELIST := $(MACRO_DIR)/macros.f
MACRO_SOURCES = $(filter %.sv,$(file < $(MACRO_FILELIST)))
MACROS = $(basename $(notdir $(filter $(MACRO_DIR)/fakeram7_% $(MACRO_DIR)/fakeregfile_%,$(MACRO_SOURCES))))
ELAB_TOPS := rtl/elab_tops.txt
VERILATOR_WAIVERS := dv/lint/verilator.vlt
SLANG_WAIVERS := dv/lint/slang.f
BUILD_DIR := build

# Test settings: runs at a time, and compile jobs and concurrent builds of the Verilator models
JOBS ?= 4
VERILATOR_JOBS ?= 2
VERILATOR_BUILDS ?= 2
TEST_TIMEOUT ?= 1200
# A Verilator build has its own limit, since the instrumented full top takes longest
BUILD_TIMEOUT ?= 1800
TESTS ?=
TEST_LISTS ?=
TEST_OPTIONS ?=

# Formal proofs at a time, and the limit of one proof in seconds
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 1200

# Coverage runs the instrumented models that make test builds, in the same folder
COVERAGE_GOAL := 90
COVERAGE_DIR = $(BUILD_DIR)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
# Folder of a make test run whose passing runs coverage may take instead of running them again
COVERAGE_REUSE ?=

# Open tools
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
VERILATOR_VERSION := 5.052
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= python3
SBY ?= sby
OPEN_TOOLS := $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) $(VERIBLE_FORMAT) $(PYTHON) g++ perl $(SBY) yosys

include tools/tools.mk

.PHONY: help ci lint test regress coverage elab mutants model synth synth-bank synth-small pnr equiv gatesim check-tools format clean formal

help:
	@echo "make ci           lint, test, coverage, elab and formal, as CI runs them"
	@echo "make lint         Verilator and slang on the full and small builds"
	@echo "make test         every test in dv/**/tests.txt, each line marked regress in Verilator alone (JOBS=$(JOBS), TESTS=name ...)"
	@echo "make regress      every test in dv/**/tests.txt in both simulators, before a release"
	@echo "make coverage     line, branch and cover point coverage of the RTL against the $(COVERAGE_GOAL) % goal"
	@echo "make elab         synthesis lint of every top in $(ELAB_TOPS)"
	@echo "make formal       every proof in dv/formal/*.sby (FORMAL_JOBS=$(FORMAL_JOBS))"
	@echo "make mutants      the active rows of dv/mutants/mutants.tsv, each on its own copy (JOBS=$(JOBS))"
	@echo "make model        protocol models (not part of CI)"
	@echo "make synth        full-size synthesis and timing at the slow corner, each bank a block of its own"
	@echo "make synth-bank   one full-size bank (BANK_ID=0) with the unit budgets of the constraints"
	@echo "make synth-small  the two-bank build that make pnr lays out"
	@echo "make pnr          synthesis and layout of each unit of the small build, judged at both corners (PNR_UNIT, PNR_FROM, PNR_TO)"
	@echo "make equiv        equivalence of each unit's synthesized and routed netlists to the RTL (PNR_UNIT, EQUIV_ONLY)"
	@echo "make gatesim      the small build's netlist from unknown values through reset and a few tests"
	@echo "make check-tools  every tool the flow needs, with its version"
	@echo "make format       format the RTL with Verible"

ci:
	@status=0
	for target in lint test coverage elab formal; do
	  $(MAKE) $$target || status=1
	done
	exit $$status

# Lint both builds, and report both before failing
lint:
	@status=0
	for build in $(BUILDS); do
	  $(MAKE) lint-$$build || status=1
	done
	exit $$status

lint-%:
	@$(if $(FILELIST_$*),,echo "lint: no build named $*"; exit 1)
	test -f $(FILELIST_$*) || { echo "lint $*: file list $(FILELIST_$*) is missing"; exit 1; }
	mkdir -p $(BUILD_DIR)/lint/$*
	status=0

	# Run Verilator
	log=$(BUILD_DIR)/lint/$*/verilator.log
	if (set -x; $(VERILATOR) --lint-only -Wall $(VERILATOR_WAIVERS) -f $(MACRO_FILELIST) \
	    -f $(FILELIST_$*)) > $$log 2>&1; then
	  echo "lint $*: Verilator clean"
	else
	  cat $$log
	  echo "lint $*: Verilator FAILED, see $$log"
	  status=1
	fi

	# Run slang without -Weverything, which flags every loop index compared with an int parameter
	log=$(BUILD_DIR)/lint/$*/slang.log
	if (set -x; $(SLANG) -Wextra -Wconversion -Werror --error-limit 0 -f $(SLANG_WAIVERS) \
	    -f $(MACRO_FILELIST) -f $(FILELIST_$*)) > $$log 2>&1; then
	  echo "lint $*: slang clean"
	else
	  cat $$log
	  echo "lint $*: slang FAILED, see $$log"
	  status=1
	fi
	exit $$status

test:
	@echo "test: register map outputs against their table"
	$(PYTHON) sw/gen_regs.py --check
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --build-timeout $(BUILD_TIMEOUT) --build-dir $(BUILD_DIR)/test \
	  --verilator $(VERILATOR) --verilator-jobs $(VERILATOR_JOBS) --builds $(VERILATOR_BUILDS) \
	  --save-times $(BUILD_DIR)/test/times.txt \
	  $(TEST_SIMULATORS) $(TEST_OPTIONS) $(addprefix --list ,$(TEST_LISTS)) $(TESTS)

# Run every listed test in both simulators, the lines that make test runs in Verilator alone too
regress:
	@$(MAKE) test TEST_OPTIONS=--regress

# Run the tests of the instrumented models, then merge and judge their coverage
coverage:
	@status=0
	rm -rf $(COVERAGE_DIR)
	$(PYTHON) dv/run_tests.py --coverage $(COVERAGE_DIR) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --build-timeout $(BUILD_TIMEOUT) \
	  --build-dir $(BUILD_DIR)/test --verilator $(VERILATOR) --verilator-jobs $(VERILATOR_JOBS) \
	  --builds $(VERILATOR_BUILDS) $(addprefix --reuse ,$(COVERAGE_REUSE)) \
	  $(addprefix --list ,$(TEST_LISTS)) $(TESTS) || status=1
	$(PYTHON) dv/coverage/report.py --runs $(COVERAGE_DIR)/runs.txt --exclusions $(COVERAGE_EXCLUSIONS) \
	  --out $(COVERAGE_DIR) --goal $(COVERAGE_GOAL) --verilator-coverage $(VERILATOR_COVERAGE) || status=1
	if [ $$status -ne 0 ]; then
	  echo "coverage: FAILED, see the lines above and $(COVERAGE_DIR)"
	fi
	exit $$status

# Elaborate every listed top in both builds
elab:
	@status=0
	for build in $(BUILDS); do
	  $(MAKE) elab-$$build || status=1
	done
	exit $$status

elab-%:
	@$(if $(FILELIST_$*),,echo "elab: no build named $*"; exit 1)
	test -f $(FILELIST_$*) || { echo "elab $*: file list $(FILELIST_$*) is missing"; exit 1; }
	test -f $(ELAB_TOPS) || { echo "elab $*: $(ELAB_TOPS) is missing"; exit 1; }
	mkdir -p $(BUILD_DIR)/elab/$*
	count=0
	status=0
	while read -r top overrides; do
	  count=$$((count + 1))
	  log=$(BUILD_DIR)/elab/$*/$$count-$$top.log
	  if (set -x; $(call elab_command,$$top,$$overrides,$(FILELIST_$*))) > $$log 2>&1; then
	    echo "elab $*: $$top $$overrides clean"
	  else
	    cat $$log
	    echo "elab $*: $$top $$overrides FAILED, see $$log"
	    status=1
	  fi
	done < <(sed -e 's/#.*//' -e '/^[[:space:]]*$$/d' $(ELAB_TOPS))
	if [ $$count -eq 0 ]; then
	  echo "elab $*: $(ELAB_TOPS) lists no top, so nothing was elaborated"
	  exit 1
	fi
	exit $$status

# Run every proof, and fail on any that fails or ends undecided
formal:
	@$(PYTHON) dv/formal/run.py --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT) \
	  --build-dir $(BUILD_DIR)/formal --sby $(SBY)

# Run each active mutant on its own copy of rtl/ and dv/, in the simulator that builds fastest
mutants:
	@$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --build-dir $(BUILD_DIR)/mutants --verilator $(VERILATOR) \
	  $(MUTANT_SIMULATORS)

model:
	@test -f dv/murphi/run.sh || { echo "model: dv/murphi/run.sh is missing"; exit 1; }
	bash dv/murphi/run.sh

# Slow corner of the PDK, standard cells first and RAM macros last
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
SYNTH_LIBS = $(addprefix $(SYNTH_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz) \
  $(foreach macro,$(MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_RESET = i_rst_n

# A negative slack ends synthesis, except ahead of the layout, which times the netlist again
SYNTH_SLACK_FATAL ?= 1

# Full-size synthesis target, with one bank in its place until the top is in the full build
SYNTH_TOP = pb_l2_top
SYNTH_STAND_IN = pb_bank
SYNTH_STAND_IN_OVERRIDES = BANK_ID=0
SYNTH_STAND_IN_FILELIST = rtl/bank/bank.f
SYNTH_STAND_IN_SDC = syn/pb_l2.sdc
SYNTH_DIR = $(BUILD_DIR)/synth/full

# The full top builds each bank as a block of its own, because the flat top ran out of memory. The
# top is still timed as one netlist, paths through the banks' ports included. SYNTH_BLOCKS= builds
# it flat.
FULL_SYNTH_BLOCKS = pb_bank
synth: SYNTH_BLOCKS = $(FULL_SYNTH_BLOCKS)

# The full top keeps no inner stages, which only guide the equivalence check and double the peak
# memory. make synth SYNTH_STAGES=1 keeps them for make equiv EQUIV_FULL=1.
synth: SYNTH_STAGES = 0

# One full-size bank on its own, with the bank constraints
synth-bank: SYNTH_DIR = $(BUILD_DIR)/synth/bank

# The two-bank build, or one unit of it (PNR_UNIT), which the layout takes
PNR_UNIT ?=
SMALL_TOP = $(if $(PNR_UNIT),$(PNR_UNIT),$(SYNTH_TOP))
SMALL_SYNTH_DIR = $(BUILD_DIR)/synth/small$(if $(PNR_UNIT),-$(PNR_UNIT))
synth-small: SYNTH_DIR = $(SMALL_SYNTH_DIR)

# The two-bank top builds each bank as a block of its own, so that the equivalence check can take
# one bank at a time
SMALL_SYNTH_BLOCKS = $(if $(PNR_UNIT),,pb_bank)
synth-small: SYNTH_BLOCKS = $(SMALL_SYNTH_BLOCKS)

# Synthesize the full build, the small build or one bank, and time it at the slow corner
synth synth-bank synth-small:
	@for lib in $(SYNTH_LIBS); do
	  test -f $$lib || { echo "synth: library $$lib is missing"; exit 1; }
	done
	if [ $@ = synth-small ]; then
	  top=$(SMALL_TOP); overrides=; filelist=$(FILELIST_small); sdc=syn/pb_l2.sdc
	elif [ $@ = synth-bank ]; then
	  top=$(SYNTH_STAND_IN); overrides="$(SYNTH_STAND_IN_OVERRIDES)"
	  filelist=$(SYNTH_STAND_IN_FILELIST); sdc=$(SYNTH_STAND_IN_SDC)
	elif grep -q '^[[:space:]]*rtl/top/$(SYNTH_TOP)\.sv' $(FILELIST_full); then
	  top=$(SYNTH_TOP); overrides=; filelist=$(FILELIST_full); sdc=syn/pb_l2.sdc
	else
	  top=$(SYNTH_STAND_IN); overrides="$(SYNTH_STAND_IN_OVERRIDES)"
	  filelist=$(SYNTH_STAND_IN_FILELIST); sdc=$(SYNTH_STAND_IN_SDC)
	  echo "synth: $(SYNTH_TOP) is not in $(FILELIST_full) yet, so ONE BANK ($$top $$overrides) is synthesized in its place"
	fi
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	log=$(SYNTH_DIR)/synth.log
	echo "synth: $$top from $$filelist with $$sdc, log in $$log"

	# Run synthesis
	if ! ($(call synth_command,$$top,$$overrides,$$filelist,$$sdc,$(SYNTH_DIR))) 2>&1 | tee $$log; then
	  echo "synth: peak memory $$($(call synth_peak_memory,$(SYNTH_DIR)) || echo unknown) MB"
	  echo "synth: $$top FAILED, see $$log"
	  exit 1
	fi
	echo "synth: peak memory $$($(call synth_peak_memory,$(SYNTH_DIR))) MB"

	# Read the summary, and fail if a figure is missing
	summary=$(SYNTH_DIR)/summary.txt
	test -s $$summary || { echo "synth: $$summary is missing, so timing could not be read"; exit 1; }
	declare -A figure
	while read -r key value; do figure[$$key]=$$value; done < $$summary
	for key in cells registers area worst_slack_ps total_negative_slack_ps; do
	  [[ -n "$${figure[$$key]:-}" ]] || { echo "synth: no $$key in $$summary"; exit 1; }
	done

	# Print the slack summary and the worst endpoints
	echo "synth: $$top at the slow corner, 2222 ps clock"
	printf '  %-28s %s\n' "cells" "$${figure[cells]}" "registers" "$${figure[registers]}" \
	  "area (um2)" "$${figure[area]}" "worst slack (ps)" "$${figure[worst_slack_ps]}" \
	  "total negative slack (ps)" "$${figure[total_negative_slack_ps]}"
	estimate=$$($(call synth_estimate,$(SYNTH_DIR)))
	echo "synth: estimate after layout repair: $$estimate"
	echo "synth: worst endpoints ($(SYNTH_DIR)/endpoints.txt, full paths in $(SYNTH_DIR)/paths.txt)"
	grep -m 10 '^Endpoint' $(SYNTH_DIR)/endpoints.txt | sed 's/^/  /'
	if awk -v slack="$${figure[worst_slack_ps]}" 'BEGIN { exit !(slack < 0) }'; then
	  echo "synth: TIMING FAILED, $$top misses the clock by $${figure[worst_slack_ps]#-} ps"
	  if [ "$(SYNTH_SLACK_FATAL)" = 0 ]; then
	    echo "synth: the layout times the netlist again, so the run goes on"
	    exit 0
	  fi
	  exit 1
	fi
	echo "synth: timing met"

# Layout of the small build by the stock flow, unit by unit, with four cores for the router of each.
# PNR_UNIT lays out one unit. The core port and the streaming units are separate instances of the
# top, so each is a unit of its own.
PNR_UNITS := pb_bank pb_core_port pb_svb pb_stream_engine pb_log_writer pb_low_arb pb_xbar \
  pb_fabric_if pb_maint pb_regs
PNR_DIR = $(BUILD_DIR)/pnr$(if $(PNR_UNIT),-$(PNR_UNIT))
PNR_CONFIG = syn/config.mk
PNR_CORES ?= 4
# Units laid out at a time by make pnr without PNR_UNIT. The bank, which comes first, peaks near
# 10 GB and the other units below 6 GB.
PNR_JOBS ?= 2
PNR_CORNERS = WC BC
PNR_NICKNAME = pb_l2_small$(if $(PNR_UNIT),_$(PNR_UNIT))
PNR_UNIT_SETTINGS = $(if $(PNR_UNIT),DESIGN_NAME=$(PNR_UNIT) DESIGN_NICKNAME=$(PNR_NICKNAME) \
  SYNTH_NETLIST_FILES=$(abspath $(SMALL_SYNTH_DIR))/$(PNR_UNIT).v)
PNR_RESULTS = $(abspath $(PNR_DIR))/results/asap7/$(PNR_NICKNAME)/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/$(PNR_NICKNAME)/base
PNR_UNIT_REPORTS = $(foreach unit,$(PNR_UNITS),$(unit)=$(BUILD_DIR)/pnr-$(unit)/reports/asap7/pb_l2_small_$(unit)/base)

# Make runs a recipe that calls make even in a dry run (make -n), and each of these recipes is one
# shell that calls make, so a dry run would clear and redo the layouts and proofs. They refuse it.
DRY_RUN := $(findstring n,$(firstword $(filter-out --% %=%,$(MAKEFLAGS))))

# Stages of the flow in order. PNR_FROM starts at a later stage and keeps the results before it, and
# PNR_TO stops after an earlier one, without the sign-off figures.
PNR_STAGES := synth floorplan place cts grt route finish
PNR_FROM ?= synth
PNR_TO ?= finish
PNR_PLACEMENT = $(PNR_DIR)/floorplan

# Synthesize the small build, lay it out stage by stage and judge the sign-off figures
pnr:
	@if [ -n "$(DRY_RUN)" ]; then echo "pnr: refused in a dry run, which would run the layout"; exit 1; fi
	test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME does not hold the flow"; exit 1; }

	# Lay out every unit, PNR_JOBS at a time in the order of PNR_UNITS, and judge them together
	if [ -z "$(PNR_UNIT)" ]; then
	  logs=$(BUILD_DIR)/pnr-logs
	  rm -rf $$logs
	  mkdir -p $$logs
	  status=0
	  printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I {} bash -c '
	    echo "pnr: unit {} started at $$(date -u +%H:%M:%S), log in $$0/{}.log"
	    if $(MAKE) pnr PNR_UNIT={} > $$0/{}.log 2>&1; then
	      echo "pnr: unit {} finished at $$(date -u +%H:%M:%S)"
	    else
	      tail -n 20 $$0/{}.log | sed "s/^/  {}: /"
	      echo "pnr: unit {} FAILED at $$(date -u +%H:%M:%S), see $$0/{}.log"
	      exit 1
	    fi' $$logs || status=1
	  $(PYTHON) syn/pnr_report.py $(PNR_UNIT_REPORTS) --corners $(PNR_CORNERS) || status=1
	  exit $$status
	fi
	stages=
	for stage in $(PNR_STAGES); do
	  if [ $$stage = $(PNR_FROM) ] || [ -n "$$stages" ]; then stages+="$$stage "; fi
	  [ $$stage != $(PNR_TO) ] || break
	done
	[[ " $$stages" = *" $(PNR_FROM) "* && "$$stages" = *"$(PNR_TO) " ]] || \
	  { echo "pnr: PNR_FROM=$(PNR_FROM) and PNR_TO=$(PNR_TO) must be stages of $(PNR_STAGES), in order"; exit 1; }
	netlist=$(SMALL_SYNTH_DIR)/$(SMALL_TOP).v
	log=$(PNR_DIR)/flow.log
	times=$(PNR_DIR)/stage_times.txt
	if [ $(PNR_FROM) = synth ]; then
	  if [ -f $$netlist ] && [ -z "$$(find rtl dv/macros syn/pb_l2.sdc tools/synth.tcl -newer $$netlist -print -quit)" ]; then
	    echo "pnr: $$netlist is newer than its sources, so synthesis is not run again"
	  else
	    $(MAKE) synth-small SYNTH_SLACK_FATAL=0
	  fi
	  rm -rf $(PNR_DIR)
	  mkdir -p $(PNR_DIR)
	  : > $$log
	  : > $$times
	else
	  test -f $(PNR_RESULTS)/1_2_yosys.v || { echo "pnr: no earlier run in $(PNR_DIR) to start from $(PNR_FROM)"; exit 1; }
	  echo "pnr: starting at $(PNR_FROM), with the results of the earlier stages in $(PNR_DIR)"
	fi

	# Place the macros and size the die from the netlist, for the floorplan
	if [[ " $$stages" = *" floorplan "* ]]; then
	  $(PYTHON) syn/floorplan.py --netlist $$netlist --top $(SMALL_TOP) --lef-dir $(PLATFORM_DIR)/lef \
	    --out $(abspath $(PNR_PLACEMENT))
	fi
	echo "pnr: layout of $(SMALL_TOP) at $$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl syn || echo ' with local changes'), log in $$log"
	flow_start=$$(date +%s)

	# Run the flow one stage at a time, and keep the copied netlist once the first stage is done
	for stage in $$stages; do
	  keep=
	  if [ $$stage != synth ]; then
	    keep="-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc"
	  fi
	  echo "pnr: $$stage started at $$(date -u +%H:%M:%S)" | tee -a $$log
	  start=$$(date +%s)
	  if ! (cd $(PNR_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	      WORK_HOME=$(abspath $(PNR_DIR)) PNR_PLACEMENT=$(abspath $(PNR_PLACEMENT)) NUM_CORES=$(PNR_CORES) \
	      $(PNR_UNIT_SETTINGS) $(PNR_FLOW_TOOLS) $$keep $$stage) >> $$log 2>&1; then
	    tail -n 30 $$log
	    echo "$$stage FAILED $$(( $$(date +%s) - start ))" >> $$times
	    echo "pnr: $$stage FAILED after $$(( ($$(date +%s) - start) / 60 )) min, see $$log"
	    exit 1
	  fi
	  echo "$$stage $$(( $$(date +%s) - start ))" >> $$times
	  echo "pnr: $$stage finished in $$(( ($$(date +%s) - start) / 60 )) min" | tee -a $$log
	done
	echo "pnr: flow finished in $$(( ($$(date +%s) - flow_start) / 60 )) min, stage times in $$times"
	if [ $(PNR_TO) != finish ]; then
	  echo "pnr: stopped after $(PNR_TO) (PNR_TO), so there are no sign-off figures"
	  exit 1
	fi

	# Judge the sign-off figures
	$(PYTHON) syn/pnr_report.py $(PNR_UNIT)=$(PNR_REPORTS) --corners $(PNR_CORNERS)

# Prove the synthesized and routed netlists of every unit of the small build equal to its RTL, or
# of one unit with PNR_UNIT. EQUIV_PIECES=1 proves the synthesized two-bank netlist in pieces instead,
# and EQUIV_FULL=1 adds the full build's netlist. Every netlist must already be built, and only a
# proof passes.
PNR_NETLIST = $(PNR_DIR)/results/asap7/$(PNR_NICKNAME)/base/6_final.v
EQUIV_DIR = $(BUILD_DIR)/equiv$(if $(PNR_UNIT),-$(PNR_UNIT))
EQUIV_FULL ?= 0
# The two-bank netlist is proved in pieces: each bank against its block of the netlist, and the top
# with the banks as boxes compared at their pins. EQUIV_ONLY runs only the named pieces.
EQUIV_BLOCK = pb_bank
EQUIV_ONLY ?=
EQUIV_PIECES ?= 0

equiv:
	@if [ -n "$(DRY_RUN)" ]; then echo "equiv: refused in a dry run, which would run the proofs"; exit 1; fi
	status=0

	# Prove every unit in turn
	if [ -z "$(PNR_UNIT)" ] && [ "$(EQUIV_PIECES)" != 1 ]; then
	  for unit in $(PNR_UNITS); do
	    $(MAKE) equiv PNR_UNIT=$$unit || status=1
	  done
	  exit $$status
	fi
	mkdir -p $(EQUIV_DIR)
	synthesized=$(SMALL_SYNTH_DIR)/$(SMALL_TOP).v

	# Each run: name, RTL top, netlist, file list, synthesis folder, netlist module, overrides, boxes
	wanted() { [ -z "$(EQUIV_ONLY)" ] || grep -qw -- "$$1" <<< "$(EQUIV_ONLY)"; }
	runs=()
	if [ -z "$(PNR_UNIT)" ] && [ -f $$synthesized ]; then
	  blocks=$$($(PYTHON) syn/split_netlist.py $$synthesized --top $(SMALL_TOP) | grep -E '^g_bank\[[0-9]+\]\.u_bank ' || true)
	  [ -n "$$blocks" ] || echo "equiv: the synthesized netlist has no $(EQUIV_BLOCK) blocks (synthesize with SYNTH_BLOCKS=$(EQUIV_BLOCK))"
	  box_options=
	  while read -r instance module; do
	    [ -n "$$instance" ] || continue
	    bank=$$(sed -E 's/^g_bank\[([0-9]+)\].*/\1/' <<< "$$instance")
	    if wanted bank$$bank; then
	      $(PYTHON) syn/split_netlist.py $$synthesized $(EQUIV_DIR)/bank$$bank.v --top $$module
	    fi
	    runs+=("bank$$bank|$(EQUIV_BLOCK)|$(EQUIV_DIR)/bank$$bank.v|$(FILELIST_small)|$(SMALL_SYNTH_DIR)|$$module|BANK_ID=$$bank|")
	    box_options+=" --box $$module=$(EQUIV_BLOCK)"
	  done <<< "$$blocks"
	  if [ -n "$$blocks" ]; then
	    if wanted top; then
	      $(PYTHON) syn/split_netlist.py $$synthesized $(EQUIV_DIR)/top.v --top $(SMALL_TOP) $$box_options
	    fi
	    runs+=("top|$(SMALL_TOP)|$(EQUIV_DIR)/top.v|$(FILELIST_small)|$(SMALL_SYNTH_DIR)|$(SMALL_TOP)||$(EQUIV_BLOCK)")
	  else
	    runs+=("synthesized|$(SMALL_TOP)|$$synthesized|$(FILELIST_small)|$(SMALL_SYNTH_DIR)|$(SMALL_TOP)||")
	  fi
	else
	  runs+=("synthesized|$(SMALL_TOP)|$$synthesized|$(FILELIST_small)|$(SMALL_SYNTH_DIR)|$(SMALL_TOP)||")
	fi
	if [ -n "$(PNR_UNIT)" ]; then
	  runs+=("routed|$(SMALL_TOP)|$(PNR_NETLIST)|$(FILELIST_small)|$(SMALL_SYNTH_DIR)|$(SMALL_TOP)||")
	fi
	if [ "$(EQUIV_FULL)" = 1 ]; then
	  runs+=("full|$(SYNTH_TOP)|$(SYNTH_DIR)/$(SYNTH_TOP).v|$(FILELIST_full)|$(SYNTH_DIR)|$(SYNTH_TOP)||")
	fi

	# Prove each run within its own limits
	for run in "$${runs[@]}"; do
	  IFS='|' read -r name top netlist filelist synth_dir net_top overrides boxes <<< "$$run"
	  wanted $$name || continue
	  if [ ! -f $$netlist ] || [ ! -d $$synth_dir/stages ]; then
	    echo "equiv $$name: FAILED, $$netlist or $$synth_dir/stages is missing (run make synth-small, make pnr or make synth first)"
	    status=1
	    continue
	  fi
	  log=$(EQUIV_DIR)/$$name.log
	  echo "equiv $$name: $$net_top of $$netlist against the RTL of $$top $$overrides in $$filelist$${boxes:+ with $$boxes as boxes}, log in $$log"
	  start=$$(date +%s)
	  if ($(call equiv_command,$$top,$$filelist,$$netlist,$$synth_dir/stages,$(EQUIV_DIR)/$$name,$$net_top,$$overrides,$$boxes)) > $$log 2>&1; then
	    echo "equiv $$name: EQUIVALENT in $$(( $$(date +%s) - start )) s"
	  else
	    tail -n 5 $$log
	    echo "equiv $$name: FAILED after $$(( $$(date +%s) - start )) s, see $$log"
	    status=1
	  fi
	done
	exit $$status

# Run the small build's netlist from unknown values through reset, the initialization walk and a
# few top-level tests. The tests that reach macros by their RTL paths can't run on a netlist.
GATESIM_TESTS ?= tc_reset_alone tc_unloaded_latency
GATESIM_NETLIST ?= $(SMALL_SYNTH_DIR)/pb_l2_top.v
GATESIM_DIR = $(BUILD_DIR)/gatesim

gatesim:
	@test -f $(GATESIM_NETLIST) || { echo "gatesim: FAILED, $(GATESIM_NETLIST) is missing (run make synth-small)"; exit 1; }
	test -d $(PLATFORM_DIR)/verilog/stdcell || { echo "gatesim: FAILED, no cell models in $(PLATFORM_DIR)/verilog/stdcell"; exit 1; }
	mkdir -p $(GATESIM_DIR)

	# Rename the netlist's top, which the shell with the RTL's ports wraps
	netlist=$(GATESIM_DIR)/pb_l2_top_netlist.v
	sed '0,/^module pb_l2_top\b/s//module pb_l2_top_netlist/' $(GATESIM_NETLIST) > $$netlist
	grep -q '^module pb_l2_top_netlist\b' $$netlist || { echo "gatesim: FAILED, no module pb_l2_top in $(GATESIM_NETLIST)"; exit 1; }
	status=0
	for test in $(GATESIM_TESTS); do
	  log=$(GATESIM_DIR)/$$test.log
	  echo "gatesim: $$test on $(GATESIM_NETLIST), log in $$log"
	  start=$$(date +%s)
	  result=0
	  ($(call gatesim_command,$$test,$$netlist,$(GATESIM_DIR)/cache)) > $$log 2>&1 || result=$$?
	  seconds=$$(( $$(date +%s) - start ))

	  # Pass only on the test's own verdict, a clean log and every control output known
	  known=$$(grep -oE '\[gate\] control outputs known on [0-9]+ of [0-9]+' $$log | tail -n 1 || true)
	  if [ $$result -eq 0 ] && grep -q "^PASS $$test$$" $$log && ! grep -qE '$(GATESIM_FAIL)' $$log \
	      && [ -n "$$known" ] && awk '{ exit !($$6 == $$8 && $$8 > 0) }' <<< "$$known"; then
	    echo "gatesim: $$test passed in $$seconds s, $${known#\[gate\] }"
	  else
	    grep -E '$(GATESIM_FAIL)|^FAIL|\[gate\]' $$log | head -n 10 || tail -n 10 $$log
	    echo "gatesim: $$test FAILED (exit $$result) after $$seconds s, see $$log"
	    status=1
	  fi
	done
	exit $$status

check-tools:
	@status=0
	for tool in $(OPEN_TOOLS) $(TEAM_TOOLS); do
	  if command -v $$tool > /dev/null; then
	    printf '%-24s %s\n' $$tool "$$($$tool --version 2>&1 | grep -m 1 . || true)"
	  else
	    echo "$$tool: not found on PATH"
	    status=1
	  fi
	done
	if command -v $(VERILATOR) > /dev/null; then
	  version=$$($(VERILATOR) --version | awk '{print $$2}')
	  if [ "$$version" != "$(VERILATOR_VERSION)" ]; then
	    echo "Verilator is $$version, but coverage and the tests expect $(VERILATOR_VERSION)"
	    status=1
	  fi
	fi
	exit $$status

format:
	@$(VERIBLE_FORMAT) --inplace $$(find rtl -name '*.sv')

clean:
	rm -rf $(BUILD_DIR)/lint $(BUILD_DIR)/test $(BUILD_DIR)/coverage $(BUILD_DIR)/elab $(BUILD_DIR)/formal $(BUILD_DIR)/ci
