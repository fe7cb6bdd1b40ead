# correction search unit testbench

SEARCH_BUILD := $(or $(BUILD),build)/search
SEARCH_BIN := $(SEARCH_BUILD)/obj/smie_search_tb

SEARCH_SRC := rtl/smie_pkg.sv rtl/smie_regs_pkg.sv rtl/smie_sbox.sv rtl/smie_aes_round.sv \
  rtl/smie_aes_key_step.sv rtl/smie_search_pkg.sv rtl/smie_search_aes.sv rtl/smie_search_jobs.sv \
  rtl/smie_search_ctrl.sv rtl/smie_search_ahead.sv rtl/smie_search_feed.sv rtl/smie_search.sv
SEARCH_CHK := rtl/chk/smie_search_chk.sv rtl/chk/smie_search_bind.sv
SEARCH_TB := dv/unit/search/smie_search_tb_pkg.sv dv/unit/search/smie_search_tb.sv \
  dv/unit/search/smie_search_exit.cpp
SEARCH_DEPS := $(SEARCH_SRC) $(SEARCH_CHK) $(SEARCH_TB) dv/unit/search/smie_search_tests.svh \
  dv/tb/smie_tb_aes.svh mk/search.mk

# The test model has no coverage counters, because they change the order in which the testbench
# draws its random numbers (doc/testplan.rst, Coverage). make coverage builds its own.
SEARCH_VFLAGS = --assert -O3 $(VERILATOR_LONG_CXX) -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
  --x-assign unique -Idv/unit/search -Idv/tb --top-module smie_search_tb

$(SEARCH_BIN): $(SEARCH_DEPS)
	@mkdir -p $(SEARCH_BUILD)/obj
	@$(call cpu_time,test-search) $(VERILATE) $(SEARCH_VFLAGS) --Mdir $(SEARCH_BUILD)/obj \
	  -o smie_search_tb $(SEARCH_SRC) $(SEARCH_CHK) $(SEARCH_TB)
	@+$(call cpu_time,test-search) $(call model_cxx,$(SEARCH_BUILD)/obj,smie_search_tb,$(MODEL_CXX_FAST))

.PHONY: test-search search-w3

# small weights only, the weight-2 jobs keep the run near a minute
test-search: $(SEARCH_BIN)
	@$(SEARCH_BIN) +verilator+rand+reset+2 +verilator+seed+1 +test=all \
	  > $(SEARCH_BUILD)/test.log 2>&1; status=$$?; cat $(SEARCH_BUILD)/test.log; \
	  grep -qE '^[0-9]+ passed, [0-9]+ failed' $(SEARCH_BUILD)/test.log || status=1; exit $$status

# one full weight-3 fix, about 22.4 million cycles
search-w3: $(SEARCH_BIN)
	$(SEARCH_BIN) +verilator+rand+reset+2 +verilator+seed+1 +test=w3 +watchdog=30000000

# one test, ending at its first failing check (ONE_TEST, ONE_SEED)
.PHONY: test-search-build test-search-one test-search-list
test-search-build: $(SEARCH_BIN)

test-search-one: $(SEARCH_BIN)
	@$(SEARCH_BIN) +verilator+rand+reset+2 +verilator+seed+$(ONE_SEED) +test=$(ONE_TEST) +stop_at_failure

test-search-list:
	@sed -n 's/.*name == "all" || name == "\([a-z0-9_]*\)".*/\1 1/p' dv/unit/search/smie_search_tests.svh
