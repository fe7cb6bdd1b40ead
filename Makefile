SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

# Verilated models compile through ccache where it is installed, so that the runtime library and
# the files a planted fault leaves unchanged compile once. The models include a precompiled header,
# which ccache caches only with this sloppiness.
CCACHE := $(shell command -v ccache)
export OBJCACHE ?= $(if $(CCACHE),ccache)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

# C++ options of the verilated models. Verilator groups its output files by the job count unless
# told otherwise, and a group that changes misses the cache, so the grouping is fixed here. The
# top level keeps 16 groups and the unit testbenches one object per file. -O1 simulates as fast as
# the default -Os and compiles in about half the time. Testbenches whose runs take a few seconds
# build at -O0.
VERILATOR_TOP_CXX := --output-groups 16 -MAKEFLAGS OPT_FAST=-O1
VERILATOR_LONG_CXX := --output-groups 0 -MAKEFLAGS OPT_FAST=-O1
VERILATOR_SHORT_CXX := --output-groups 0 -MAKEFLAGS OPT_FAST=-O0

RTL_F := rtl/smie.f
CHK_F := rtl/smie_chk.f
PARAMS_default := -GSMIE_HAS_SEARCH=1 -GSMIE_HAS_SCRUB=1
PARAMS_minimal := -GSMIE_HAS_SEARCH=0 -GSMIE_HAS_SCRUB=0
CONFIGS := default minimal

.PHONY: all lint elab test model mutants clean
all: lint test elab

include $(sort $(wildcard mk/*.mk))

# verilator and slang on each shipped build
lint:
	@set -e; for cfg in $(CONFIGS); do \
	  p="$(PARAMS_default)"; [ $$cfg = minimal ] && p="$(PARAMS_minimal)"; \
	  echo "lint verilator $$cfg"; \
	  verilator --lint-only -Wall -f $(RTL_F) --top-module smie_top $$p; \
	  echo "lint slang $$cfg"; \
	  slang -q -f $(RTL_F) --top smie_top $$p; \
	done

# yosys reads the whole design; latches, loops, undriven and multiply driven nets fail
elab:
	@set -e; mkdir -p $(BUILD)/elab; for cfg in $(CONFIGS); do \
	  p="$(PARAMS_default)"; [ $$cfg = minimal ] && p="$(PARAMS_minimal)"; \
	  echo "elab $$cfg"; \
	  scripts/elab.sh $$cfg "$$p" $(BUILD)/elab; \
	done

# unit and top-level tests, one summary line at the end
test:
	@scripts/run_tests.sh $(BUILD) $(JOBS)

mutants:
	@scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

check-regs-header:
	@python3 scripts/check_regs_header.py

# the command continuous integration runs. Lint and elab run niced beside the tests. The planted
# faults, coverage and formal follow the tests side by side, the faults first because their builds
# take the tests' objects from ccache. Every step runs to its end so that one failure does not hide
# another
ci:
	@mkdir -p $(BUILD)/logs; status=0; \
	nice -n 10 $(MAKE) -s lint >$(BUILD)/logs/lint.log 2>&1 & lint=$$!; \
	nice -n 10 $(MAKE) -s elab >$(BUILD)/logs/elab.log 2>&1 & elab=$$!; \
	$(MAKE) -s test || status=1; \
	$(MAKE) -s coverage JOBS=4 >$(BUILD)/logs/coverage.log 2>&1 & coverage=$$!; \
	$(MAKE) -s formal >$(BUILD)/logs/formal.log 2>&1 & formal=$$!; \
	$(MAKE) -s mutants JOBS=6 || status=1; \
	wait $$lint || { status=1; echo "lint failed"; }; cat $(BUILD)/logs/lint.log; \
	wait $$elab || { status=1; echo "elab failed"; }; cat $(BUILD)/logs/elab.log; \
	wait $$formal || { status=1; echo "formal failed"; }; cat $(BUILD)/logs/formal.log; \
	wait $$coverage || { status=1; echo "coverage failed"; }; cat $(BUILD)/logs/coverage.log; \
	exit $$status
