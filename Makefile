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

# Test settings
JOBS ?= 4
TEST_TIMEOUT ?= 600
TESTS ?=
TEST_LISTS ?=

# Open tools
VERILATOR ?= verilator
VERILATOR_VERSION := 5.052
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= python3
OPEN_TOOLS := $(VERILATOR) $(SLANG) $(VERIBLE_FORMAT) $(PYTHON) g++ perl

include tools/tools.mk

.PHONY: help ci lint test elab model synth pnr check-tools format clean

help:
	@echo "make ci           lint, test and elab, as CI runs them"
	@echo "make lint         Verilator and slang on the full and small builds"
	@echo "make test         every test in dv/*/tests.txt in both simulators (JOBS=$(JOBS), TESTS=name ...)"
	@echo "make elab         synthesis lint of every top in $(ELAB_TOPS)"
	@echo "make model        protocol models (not part of CI)"
	@echo "make synth        full-size synthesis and timing (not wired yet)"
	@echo "make pnr          layout of the small build (not wired yet)"
	@echo "make check-tools  every tool the flow needs, with its version"
	@echo "make format       format the RTL with Verible"

ci:
	@status=0
	for target in lint test elab; do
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
	  --verilator $(VERILATOR) $(TEST_SIMULATORS) $(addprefix --list ,$(TEST_LISTS)) $(TESTS)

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

model:
	@test -f dv/murphi/run.sh || { echo "model: dv/murphi/run.sh is missing"; exit 1; }
	bash dv/murphi/run.sh

# Synthesis and layout need the top level, which does not exist yet
synth pnr:
	@echo "make $@: not wired yet, because the top level pb_l2_top does not exist (see syn/README.rst)"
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
	rm -rf $(BUILD_DIR)/lint $(BUILD_DIR)/test $(BUILD_DIR)/elab $(BUILD_DIR)/ci
