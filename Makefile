SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

# Verilated models compile through ccache where it is installed, so that the runtime library and
# the files a planted fault leaves unchanged compile once. The models include a precompiled header,
# which ccache caches only with this sloppiness.
CCACHE := $(shell command -v ccache)
export OBJCACHE ?= $(if $(CCACHE),ccache)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

# Every testbench is verilated without --build and compiled by a recursive make, so that its C++
# jobs draw on the job server of the calling make and the job count of one make bounds the whole
# build. Verilator groups its output files by the job count unless told otherwise, and a group that
# changes misses the cache, so the grouping is fixed here. The top level keeps 16 groups and the
# unit testbenches one object per file. -O1 simulates as fast as the default -Os and compiles in
# about half the time. Testbenches whose runs take a few seconds build at -O0.
VERILATE := verilator --cc --exe --main --timing
VERILATOR_TOP_CXX := --output-groups 16
VERILATOR_LONG_CXX := --output-groups 0
VERILATOR_SHORT_CXX := --output-groups 0
MODEL_CXX_FAST := OPT_FAST=-O1
MODEL_CXX_SHORT := OPT_FAST=-O0

# compiles the verilated model in folder $(1) with top module $(2) at the options $(3)
model_cxx = $(MAKE) -s -C $(1) -f V$(2).mk $(3)

# processor time of a command, one line of user and system seconds per command in $(BUILD)/cpu/$(1)
cpu_time = scripts/cpu_time.sh $(BUILD)/cpu/$(1).txt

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

# every test model, the longest builds first
.PHONY: test-models
test-models: tb-build $(OPTARB_BIN) $(SEARCH_BIN) $(foreach tb,$(KEYSTORE_NAMES),$(KEYSTORE_BUILD)/$(tb)/V$(tb)) \
  $(CRYPTO_BIN) $(WRV_BUILD)/Vsmie_wrv_tb $(INGRESS_UNIT_OBJ)/Vsmie_ingress_tb

print-%:
	@echo $($*)

mutants:
	@scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

check-regs-header:
	@python3 scripts/check_regs_header.py

# the command continuous integration runs. Lint and elab run niced beside the tests. The planted
# faults follow the tests, with formal niced beside them and the coverage report of the test runs.
# Every step runs to its end so that one failure does not hide another, and the processor time of
# every step ends the output
CI_STEPS := lint elab test mutants coverage formal

ci:
	@mkdir -p $(BUILD)/logs; rm -f $(foreach step,$(CI_STEPS),$(BUILD)/cpu/$(step).txt); status=0; \
	nice -n 10 $(call cpu_time,lint) $(MAKE) -s lint >$(BUILD)/logs/lint.log 2>&1 & lint=$$!; \
	nice -n 10 $(call cpu_time,elab) $(MAKE) -s elab >$(BUILD)/logs/elab.log 2>&1 & elab=$$!; \
	$(call cpu_time,test) $(MAKE) -s test || status=1; \
	$(call cpu_time,coverage) $(MAKE) -s coverage >$(BUILD)/logs/coverage.log 2>&1 & coverage=$$!; \
	nice -n 10 $(call cpu_time,formal) $(MAKE) -s formal >$(BUILD)/logs/formal.log 2>&1 & formal=$$!; \
	$(call cpu_time,mutants) $(MAKE) -s mutants || status=1; \
	wait $$lint || { status=1; echo "lint failed"; }; cat $(BUILD)/logs/lint.log; \
	wait $$elab || { status=1; echo "elab failed"; }; cat $(BUILD)/logs/elab.log; \
	wait $$formal || { status=1; echo "formal failed"; }; cat $(BUILD)/logs/formal.log; \
	wait $$coverage || { status=1; echo "coverage failed"; }; cat $(BUILD)/logs/coverage.log; \
	$(MAKE) -s cpu-report; \
	exit $$status

# processor time (user and system) and wall time of each step of the last make ci, the test suites
# under the test step. A step without its figure is reported so
.PHONY: cpu-report
cpu-report:
	@echo "processor time of make ci on $(JOBS) cores"
	@for step in $(CI_STEPS); do \
	  if [ -s $(BUILD)/cpu/$$step.txt ]; then \
	    awk -v step=$$step '{ cpu += $$1 + $$2; wall += $$3 } \
	      END { printf "%-20s %7.0f s %6.1f min, %6.1f min wall\n", step, cpu, cpu / 60, wall / 60 }' \
	      $(BUILD)/cpu/$$step.txt; \
	  else echo "$$step: no figure"; fi; \
	  if [ $$step = test ]; then \
	    for suite in check-regs-header test-crypto test-keystore test-ingress test-optarb test-wrv \
	      test-search test-top; do \
	      if [ -s $(BUILD)/cpu/$$suite.txt ]; then \
	        awk -v suite=$$suite '{ cpu += $$1 + $$2 } \
	          END { printf "  %-18s %7.0f s, its models and runs\n", suite, cpu }' $(BUILD)/cpu/$$suite.txt; \
	      else echo "  $$suite: no figure"; fi; \
	    done; \
	  fi; \
	done
	@cat $(foreach step,$(CI_STEPS),$(wildcard $(BUILD)/cpu/$(step).txt)) /dev/null | \
	  awk '{ cpu += $$1 + $$2 } END { printf "%-20s %7.0f s %6.1f min\n", "total", cpu, cpu / 60 }'
