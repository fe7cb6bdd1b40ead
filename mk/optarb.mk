# op table and arbiter unit testbench

OPTARB_BUILD := $(or $(BUILD),build)/optarb
OPTARB_BIN := $(OPTARB_BUILD)/obj/smie_optarb_tb
OPTARB_TEST ?= all

OPTABLE_SRC := rtl/smie_optable_merge.sv rtl/smie_optable_lists.sv rtl/smie_optable_wake.sv \
  rtl/smie_optable.sv
OPTABLE_CHK := rtl/chk/smie_optable_chk.sv rtl/chk/smie_optable_bind.sv
ARB_SRC := rtl/smie_arb_group.sv rtl/smie_arb_source.sv rtl/smie_arb_answer.sv rtl/smie_arb.sv
ARB_CHK := rtl/chk/smie_arb_chk.sv rtl/chk/smie_arb_group_chk.sv rtl/chk/smie_arb_bind.sv
OPTARB_TB := dv/unit/optarb/smie_optarb_tb.sv dv/unit/optarb/smie_optarb_exit.cpp
OPTARB_DEPS := rtl/smie_pkg.sv rtl/smie_list_pkg.sv rtl/smie_arb_pkg.sv $(OPTABLE_SRC) $(OPTABLE_CHK) $(ARB_SRC) $(ARB_CHK) $(OPTARB_TB) \
  dv/unit/optarb/smie_optarb_tests.svh

$(OPTARB_BIN): $(OPTARB_DEPS) $(COV_VLT)
	@mkdir -p $(OPTARB_BUILD)/obj
	@$(call cpu_time,test-optarb) $(VERILATE) --timescale 1ns/1ps --assert $(VERILATOR_LONG_CXX) \
	  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique -Idv/unit/optarb \
	  $(COV_FLAGS) --top-module smie_optarb_tb --Mdir $(OPTARB_BUILD)/obj -o smie_optarb_tb \
	  rtl/smie_pkg.sv rtl/smie_list_pkg.sv rtl/smie_arb_pkg.sv $(OPTABLE_SRC) $(ARB_SRC) $(OPTABLE_CHK) $(ARB_CHK) $(OPTARB_TB)
	@+$(call cpu_time,test-optarb) $(call model_cxx,$(OPTARB_BUILD)/obj,smie_optarb_tb,$(MODEL_CXX_FAST))

.PHONY: test-optarb lint-optarb

# two seeds, because random initial values reach different reset-time corners
OPTARB_SEEDS ?= 1 2

test-optarb: $(OPTARB_BIN)
	@mkdir -p $(COV_DATA)
	@pass=0; fail=0; status=0; for seed in $(OPTARB_SEEDS); do \
	  $(OPTARB_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed +test=$(OPTARB_TEST) \
	    $(call cov_file,optarb_$$seed) > $(OPTARB_BUILD)/seed_$$seed.log 2>&1 || status=1; \
	  cat $(OPTARB_BUILD)/seed_$$seed.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(OPTARB_BUILD)/seed_$$seed.log | tail -n 1); \
	  if [ -z "$$line" ]; then fail=$$((fail + 1)); status=1; continue; fi; \
	  pass=$$((pass + $${line%% passed*})); f=$${line#*passed, }; fail=$$((fail + $${f%% failed*})); \
	done; echo "$$pass passed, $$fail failed"; exit $$status

lint-optarb:
	verilator --lint-only -Wall rtl/smie_pkg.sv rtl/smie_list_pkg.sv rtl/smie_arb_pkg.sv $(OPTABLE_SRC) $(OPTABLE_CHK) \
	  --top-module smie_optable
	verilator --lint-only -Wall rtl/smie_pkg.sv rtl/smie_list_pkg.sv rtl/smie_arb_pkg.sv $(ARB_SRC) $(ARB_CHK) --top-module smie_arb
	slang --quiet rtl/smie_pkg.sv rtl/smie_list_pkg.sv rtl/smie_arb_pkg.sv $(OPTABLE_SRC) $(OPTABLE_CHK) --top smie_optable
	slang --quiet rtl/smie_pkg.sv rtl/smie_list_pkg.sv rtl/smie_arb_pkg.sv $(ARB_SRC) $(ARB_CHK) --top smie_arb

# one test on one seed, ending at its first failing check (ONE_TEST, ONE_SEED)
.PHONY: test-optarb-build test-optarb-one test-optarb-list
test-optarb-build: $(OPTARB_BIN)

test-optarb-one: $(OPTARB_BIN)
	@$(OPTARB_BIN) +verilator+rand+reset+2 +verilator+seed+$(ONE_SEED) +test=$(ONE_TEST) +stop_at_failure \
	  +verilator+coverage+file+/dev/null

# the tests of the full run in its order, each seed in turn
test-optarb-list:
	@for seed in $(OPTARB_SEEDS); do \
	  sed -n "/test_names = (name == \"all\")/,/^ *:/p" dv/unit/optarb/smie_optarb_tb.sv | \
	    grep -o '"[a-z0-9_]*"' | tr -d '"' | grep -vx all | sed "s/$$/ $$seed/"; \
	done

# cycle model of the arbiter's shares, run outside CI
.PHONY: arb-share
arb-share:
	@python3 dv/unit/optarb/smie_arb_share.py $(if $(ARB_CASE),--case $(ARB_CASE))

# cycle model of the merge lanes, credits and arbiter, run outside CI
.PHONY: merge-share
merge-share:
	@python3 dv/unit/optarb/smie_merge_share.py $(if $(MERGE_CASE),--case $(MERGE_CASE))
