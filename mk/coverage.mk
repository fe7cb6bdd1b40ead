# line, branch and cover point coverage of the test suites over rtl/*.sv
COV_BUILD = $(BUILD)/cov
COV_FLAGS = --coverage-line --coverage-user $(COV_BUILD)/coverage.vlt
COV_WAIVERS := dv/coverage_waivers.txt
COV_TESTPLAN := doc/testplan.rst
COV_LOG = >$(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

COV_TOP = $(COV_BUILD)/top/default/smie_tb $(COV_BUILD)/top/minimal/smie_tb
COV_CRYPTO = $(COV_BUILD)/crypto/Vsmie_crypto_tb
COV_KEYSTORE = $(foreach tb,$(KEYSTORE_NAMES),$(COV_BUILD)/keystore/$(tb)/model)
COV_INGRESS = $(COV_BUILD)/ingress/Vsmie_ingress_tb
COV_OPTARB = $(COV_BUILD)/optarb/smie_optarb_tb
COV_WRV = $(COV_BUILD)/wrv/Vsmie_wrv_tb
COV_SEARCH = $(COV_BUILD)/search/smie_search_tb
COV_MODELS = $(COV_TOP) $(COV_CRYPTO) $(COV_KEYSTORE) $(COV_INGRESS) $(COV_OPTARB) $(COV_WRV) \
  $(COV_SEARCH)

# the long top-level tests start first, when the test target names them
COV_DEFAULT_REST = $(filter-out $(DV_TESTS_FIRST),$(DV_TESTS))

# the top-level run of configuration $(1) for the test:seed pair in t
cov_top_run = echo "$(1)_$${t%%:*} $(COV_BUILD)/top/$(1)/smie_tb +TEST=$${t%%:*} +SEED=$${t\#*:} \
  +verilator+seed+$${t\#*:} +verilator+rand+reset+2"

.PHONY: coverage cov-models cov-runs

# the unit source lists are set in files included after this one, so prerequisites that name
# them are expanded a second time
.SECONDEXPANSION:

# only the design files get line counters, and the checkers keep their cover points. The file is
# rewritten only when its text changes, so that an edit here rebuilds nothing else
$(COV_BUILD)/coverage.vlt: mk/coverage.mk
	@mkdir -p $(@D)
	@printf '`verilator_config\ncoverage_off -file "dv/*"\ncoverage_off -file "rtl/chk/*"\n' >$@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

# the builds of the test targets, with coverage counters
$(COV_BUILD)/top/%/smie_tb: $$(DV_SRCS) $(COV_BUILD)/coverage.vlt
	@mkdir -p $(@D)
	verilator --binary --timing --assert -j $(JOBS) $(VERILATOR_TOP_CXX) -Wno-fatal -Wno-lint \
	  -Wno-style --x-initial unique --x-assign unique --timescale 1ns/1ps $(COV_FLAGS) \
	  -f $(DV_RTL_F) $(DV_CHK_ARGS) -Idv/tb -f $(DV_TB_F) --top-module smie_tb_top $(PARAMS_$*) \
	  --Mdir $(@D)/obj -o ../smie_tb $(COV_LOG)

$(COV_CRYPTO): $$(CRYPTO_RTL) $$(CRYPTO_TB) $(COV_BUILD)/coverage.vlt
	@mkdir -p $(@D)
	verilator --binary --timing --assert -j $(JOBS) $(VERILATOR_SHORT_CXX) --x-initial unique \
	  --x-assign unique $(COV_FLAGS) --top-module smie_crypto_tb -Mdir $(@D) \
	  $(CRYPTO_RTL) $(CRYPTO_TB) $(COV_LOG)

# fields of name:top:parameters in KEYSTORE_TBS
cov_keystore_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(KEYSTORE_TBS))))

$(COV_BUILD)/keystore/%/model: dv/unit/keystore/$$(call cov_keystore_field,$$*,2).sv \
  $$(KEYSTORE_RTL) $(COV_BUILD)/coverage.vlt
	@mkdir -p $(@D)
	$(VERILATOR) $(KEYSTORE_VFLAGS) $(COV_FLAGS) --Mdir $(@D) \
	  --top-module $(call cov_keystore_field,$*,2) $(call cov_keystore_field,$*,3) -o model \
	  $(KEYSTORE_RTL) dv/unit/keystore/$(call cov_keystore_field,$*,2).sv $(COV_LOG)

$(COV_INGRESS): $$(INGRESS_UNIT_SRC) $$(INGRESS_UNIT_DIR)/smie_ingress_tb_finish.cpp \
  $(COV_BUILD)/coverage.vlt
	@mkdir -p $(@D)
	verilator --binary --timing --assert -j $(JOBS) $(VERILATOR_SHORT_CXX) --x-initial unique \
	  --x-assign unique --timescale 1ns/100ps $(COV_FLAGS) --top-module smie_ingress_tb \
	  --Mdir $(@D) -CFLAGS -DVL_USER_FINISH $(INGRESS_UNIT_SRC) \
	  $(INGRESS_UNIT_DIR)/smie_ingress_tb_finish.cpp $(COV_LOG)

$(COV_OPTARB): $$(OPTARB_DEPS) $(COV_BUILD)/coverage.vlt
	@mkdir -p $(@D)
	verilator --binary --timing --timescale 1ns/1ps --assert -j $(JOBS) $(VERILATOR_LONG_CXX) \
	  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique -Idv/unit/optarb \
	  $(COV_FLAGS) --top-module smie_optarb_tb --Mdir $(@D)/obj -o ../smie_optarb_tb \
	  rtl/smie_pkg.sv rtl/smie_list_pkg.sv $(OPTABLE_SRC) $(ARB_SRC) $(OPTABLE_CHK) $(ARB_CHK) \
	  $(OPTARB_TB) $(COV_LOG)

$(COV_WRV): $$(WRV_RTL) $$(WRV_CHK) $$(WRV_TB) $$(WRV_INC) $(COV_BUILD)/coverage.vlt
	@mkdir -p $(@D)
	verilator --binary --timing --assert -j $(JOBS) $(VERILATOR_SHORT_CXX) --x-initial unique \
	  --x-assign unique -Idv/unit/wrv $(COV_FLAGS) --top-module smie_wrv_tb -Mdir $(@D) \
	  -o Vsmie_wrv_tb $(WRV_RTL) $(WRV_CHK) $(WRV_TB) $(COV_LOG)

$(COV_SEARCH): $$(SEARCH_DEPS) $(COV_BUILD)/coverage.vlt
	@mkdir -p $(@D)
	verilator --binary --timing --assert -j $(JOBS) -O3 $(VERILATOR_LONG_CXX) -Wno-fatal \
	  -Wno-lint -Wno-style --x-initial unique --x-assign unique -Idv/unit/search -Idv/tb \
	  $(COV_FLAGS) --top-module smie_search_tb --Mdir $(@D)/obj -o ../smie_search_tb \
	  $(SEARCH_SRC) $(SEARCH_CHK) $(SEARCH_TB) $(COV_LOG)

cov-models: $$(COV_MODELS)

# one run a line (name, model, arguments), with the seeds of the test targets
cov-runs:
	@mkdir -p $(COV_BUILD)
	@{ for t in $(DV_TESTS_FIRST); do $(call cov_top_run,default); done; \
	  echo "search $(COV_SEARCH) +verilator+rand+reset+2 +verilator+seed+1 +test=all"; \
	  for seed in $(OPTARB_SEEDS); do \
	    echo "optarb_$$seed $(COV_OPTARB) +verilator+rand+reset+2 +verilator+seed+$$seed" \
	      "+test=$(OPTARB_TEST)"; \
	  done; \
	  for t in $(DV_TESTS_MINIMAL); do $(call cov_top_run,minimal); done; \
	  for t in $(COV_DEFAULT_REST); do $(call cov_top_run,default); done; \
	  echo "crypto $(COV_CRYPTO) +verilator+rand+reset+2 +verilator+seed+1 +verilator+quiet"; \
	  for tb in $(KEYSTORE_NAMES); do \
	    echo "$$tb $(COV_BUILD)/keystore/$$tb/model +verilator+rand+reset+2" \
	      "+verilator+seed+$(KEYSTORE_SEED)"; \
	  done; \
	  echo "ingress $(COV_INGRESS) +verilator+rand+reset+2 +verilator+seed+1 +verilator+quiet"; \
	  echo "wrv $(COV_WRV) +verilator+rand+reset+2 +verilator+seed+$(WRV_SEED) +seed=$(WRV_SEED)" \
	    "+verilator+quiet"; } >$(COV_BUILD)/runs.txt

# two models build side by side, because the testbench classes of a top-level model compile as
# one long job
coverage: cov-runs
	@$(MAKE) -s -j2 cov-models JOBS=$$(( ($(JOBS) + 1) / 2 ))
	@python3 scripts/coverage.py --build $(COV_BUILD) --jobs $(JOBS) --runs $(COV_BUILD)/runs.txt \
	  --waivers $(COV_WAIVERS) --testplan $(COV_TESTPLAN) --known $(DV_KNOWN)
