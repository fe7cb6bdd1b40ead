# line, branch and cover point coverage of the test suites over rtl/*.sv

# Every test model is built with the coverage counters and every test run writes its counters to
# $(COV_DATA)/<run>.dat, so the coverage report reads the runs of the last make test. Runs for
# other purposes write theirs to /dev/null.
COV_BUILD = $(BUILD)/cov
COV_DATA = $(COV_BUILD)/dat
COV_VLT = $(COV_BUILD)/coverage.vlt
COV_FLAGS = --coverage-line --coverage-user $(COV_VLT)
COV_WAIVERS := dv/coverage_waivers.txt
COV_TESTPLAN := doc/testplan.rst

# the counter file of run $(1)
cov_file = +verilator+coverage+file+$(COV_DATA)/$(1).dat

.PHONY: coverage cov-runs

# only the design files get line counters, and the checkers keep their cover points. The file is
# rewritten only when its text changes, so that an edit here rebuilds nothing else
$(COV_VLT): mk/coverage.mk
	@mkdir -p $(@D)
	@printf '`verilator_config\ncoverage_off -file "dv/*"\ncoverage_off -file "rtl/chk/*"\n' >$@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

# The search testbench draws its random numbers in another order when the model has counters, so
# its test model has none and the coverage target builds and runs a model of its own
COV_SEARCH = $(COV_BUILD)/search/obj/smie_search_tb

# the unit source lists are set in files included after this one
.SECONDEXPANSION:

$(COV_SEARCH): $$(SEARCH_DEPS) $(COV_VLT)
	@mkdir -p $(COV_BUILD)/search
	@$(VERILATE) $(SEARCH_VFLAGS) $(COV_FLAGS) --Mdir $(COV_BUILD)/search/obj \
	  -o smie_search_tb $(SEARCH_SRC) $(SEARCH_CHK) $(SEARCH_TB) >$(COV_BUILD)/search/build.log 2>&1 \
	  || { tail -n 30 $(COV_BUILD)/search/build.log; exit 1; }
	@+$(call model_cxx,$(COV_BUILD)/search/obj,smie_search_tb,$(MODEL_CXX_FAST)) \
	  >>$(COV_BUILD)/search/build.log 2>&1 || { tail -n 30 $(COV_BUILD)/search/build.log; exit 1; }

.PHONY: cov-search
cov-search: $(COV_SEARCH)
	@mkdir -p $(COV_DATA)
	@$(COV_SEARCH) +verilator+rand+reset+2 +verilator+seed+1 +test=all $(call cov_file,search) \
	  >$(COV_BUILD)/search/run.log 2>&1 || { tail -n 20 $(COV_BUILD)/search/run.log; exit 1; }

# the name of every run of make test that writes counters, one a line, and the search run
cov-runs:
	@mkdir -p $(COV_BUILD)
	@{ $(MAKE) -s test-top-list | while read cfg name seed; do echo "$${cfg}_$$name"; done; \
	  echo crypto; \
	  for tb in $(KEYSTORE_NAMES); do echo $$tb; done; \
	  echo ingress; \
	  for seed in $(OPTARB_SEEDS); do echo optarb_$$seed; done; \
	  echo wrv; \
	  echo search; } >$(COV_BUILD)/runs.txt

# the report of the counters that the last make test and the search run wrote
coverage: cov-runs cov-search
	@python3 scripts/coverage.py --build $(COV_BUILD) --runs $(COV_BUILD)/runs.txt \
	  --waivers $(COV_WAIVERS) --testplan $(COV_TESTPLAN)
