#!/usr/bin/env bash
# Verilator for one-off mutant builds
# The C++ is compiled without optimization, because each mutant model runs once and briefly.
set -euo pipefail
exec "${PB_MUTANT_VERILATOR:-verilator}" "$@" -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
