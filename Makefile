SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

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
	@scripts/run_tests.sh $(BUILD)

mutants:
	@scripts/mutants.py run --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)

check-regs-header:
	@python3 scripts/check_regs_header.py

# the command continuous integration runs
ci:
	@$(MAKE) -s lint
	@$(MAKE) -s elab
	@$(MAKE) -s test
	@scripts/mutants.py run --build $(BUILD)/mutants
