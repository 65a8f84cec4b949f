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
TEST_TIMEOUT ?= 600
TESTS ?=
TEST_LISTS ?=

# Formal proofs at a time, and the limit of one proof in seconds
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 600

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

.PHONY: help ci lint test coverage elab mutants model synth synth-bank pnr check-tools format clean formal

help:
	@echo "make ci           lint, test, coverage, elab and formal, as CI runs them"
	@echo "make lint         Verilator and slang on the full and small builds"
	@echo "make test         every test in dv/**/tests.txt in both simulators (JOBS=$(JOBS), TESTS=name ...)"
	@echo "make coverage     line, branch and cover point coverage of the RTL against the $(COVERAGE_GOAL) % goal"
	@echo "make elab         synthesis lint of every top in $(ELAB_TOPS)"
	@echo "make formal       every proof in dv/formal/*.sby (FORMAL_JOBS=$(FORMAL_JOBS))"
	@echo "make mutants      the active rows of dv/mutants/mutants.tsv, each on its own copy (JOBS=$(JOBS))"
	@echo "make model        protocol models (not part of CI)"
	@echo "make synth        full-size synthesis and timing at the slow corner"
	@echo "make synth-bank   one full-size bank (BANK_ID=0) with its own constraints"
	@echo "make pnr          layout of the small build (not wired yet)"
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
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --build-dir $(BUILD_DIR)/test \
	  --verilator $(VERILATOR) --verilator-jobs $(VERILATOR_JOBS) --builds $(VERILATOR_BUILDS) \
	  $(TEST_SIMULATORS) $(addprefix --list ,$(TEST_LISTS)) $(TESTS)

# Run the tests of the instrumented models, then merge and judge their coverage
coverage:
	@status=0
	rm -rf $(COVERAGE_DIR)
	$(PYTHON) dv/run_tests.py --coverage $(COVERAGE_DIR) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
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

# Full-size synthesis target, with one bank in its place until the top is in the full build
SYNTH_TOP = pb_l2_top
SYNTH_STAND_IN = pb_bank
SYNTH_STAND_IN_OVERRIDES = BANK_ID=0
SYNTH_STAND_IN_FILELIST = rtl/bank/bank.f
SYNTH_STAND_IN_SDC = syn/pb_bank.sdc
SYNTH_DIR = $(BUILD_DIR)/synth/full

# One full-size bank on its own, with the bank constraints
synth-bank: SYNTH_DIR = $(BUILD_DIR)/synth/bank

# Synthesize the full build, or one bank, and time it at the slow corner
synth synth-bank:
	@for lib in $(SYNTH_LIBS); do
	  test -f $$lib || { echo "synth: library $$lib is missing"; exit 1; }
	done
	if [ $@ = synth-bank ]; then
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
	  echo "synth: $$top FAILED, see $$log"
	  exit 1
	fi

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
	  exit 1
	fi
	echo "synth: timing met"

pnr:
	@echo "make pnr: not wired yet (see syn/README.rst)"
	exit 1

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
