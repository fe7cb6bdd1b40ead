# write path, read verifier and fault queue unit testbench
WRV_BUILD := $(BUILD)/wrv
WRV_RTL := rtl/smie_pkg.sv rtl/smie_fifo.sv rtl/smie_ram_1r1w.sv rtl/smie_ingress_lowest.sv \
  rtl/smie_ingress_rr.sv rtl/smie_wpath_lineq.sv \
  rtl/smie_wpath.sv rtl/smie_rverify_pick.sv rtl/smie_rverify.sv rtl/smie_faultq.sv
WRV_CHK := rtl/chk/smie_wpath_chk.sv rtl/chk/smie_rverify_chk.sv rtl/chk/smie_faultq_chk.sv \
  rtl/chk/smie_wpath_bind.sv rtl/chk/smie_rverify_bind.sv rtl/chk/smie_faultq_bind.sv
WRV_TB := dv/unit/wrv/smie_wrv_tb.sv
WRV_INC := $(wildcard dv/unit/wrv/*.svh)
WRV_SEED ?= 1

.PHONY: test-wrv lint-wrv

$(WRV_BUILD)/Vsmie_wrv_tb: $(WRV_RTL) $(WRV_CHK) $(WRV_TB) $(WRV_INC) $(COV_VLT)
	@mkdir -p $(WRV_BUILD)
	@+{ $(call cpu_time,test-wrv) $(VERILATE) --assert $(VERILATOR_SHORT_CXX) --x-initial unique \
	  --x-assign unique -Idv/unit/wrv $(COV_FLAGS) --top-module smie_wrv_tb -Mdir $(WRV_BUILD) \
	  -o Vsmie_wrv_tb $(WRV_RTL) $(WRV_CHK) $(WRV_TB) && \
	  $(call cpu_time,test-wrv) $(call model_cxx,$(WRV_BUILD),smie_wrv_tb,$(MODEL_CXX_SHORT)); } \
	  >$(WRV_BUILD)/build.log 2>&1 || { cat $(WRV_BUILD)/build.log; exit 1; }

# the summary goes last, and an assertion that stops the run counts as one failure
test-wrv: $(WRV_BUILD)/Vsmie_wrv_tb
	@mkdir -p $(COV_DATA)
	@$(WRV_BUILD)/Vsmie_wrv_tb +verilator+rand+reset+2 +verilator+seed+$(WRV_SEED) +seed=$(WRV_SEED) \
	  +verilator+quiet $(call cov_file,wrv) >$(WRV_BUILD)/run.log 2>&1; rc=$$?; \
	  grep -vE '^[0-9]+ passed, [0-9]+ failed$$|Verilog .finish' $(WRV_BUILD)/run.log; \
	  grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(WRV_BUILD)/run.log \
	    || echo "$$(grep -c '^pass ' $(WRV_BUILD)/run.log) passed, 1 failed"; \
	  exit $$rc

lint-wrv:
	@set -e; for top in smie_wpath smie_rverify smie_faultq; do \
	  verilator --lint-only -Wall $(WRV_RTL) $(WRV_CHK) --top-module $$top; \
	  slang -q $(WRV_RTL) $(WRV_CHK) --top $$top; \
	done

# one test on one seed, ending at its first failing check (ONE_TEST, ONE_SEED)
.PHONY: test-wrv-build test-wrv-one test-wrv-list
test-wrv-build: $(WRV_BUILD)/Vsmie_wrv_tb

test-wrv-one: $(WRV_BUILD)/Vsmie_wrv_tb
	@$(WRV_BUILD)/Vsmie_wrv_tb +verilator+rand+reset+2 +verilator+seed+$(ONE_SEED) +seed=$(ONE_SEED) \
	  +verilator+quiet +test=$(ONE_TEST) +stop_at_failure \
	  +verilator+coverage+file+/dev/null

test-wrv-list:
	@sed -n 's/.*selected == "all" || selected == "\([a-z0-9_]*\)".*/\1 $(WRV_SEED)/p' $(WRV_TB)
