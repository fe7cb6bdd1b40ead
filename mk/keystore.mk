# key store and register block unit testbenches

BUILD ?= build
VERILATOR ?= verilator
KEYSTORE_BUILD := $(BUILD)/keystore
KEYSTORE_SEED ?= 1

KEYSTORE_RTL := \
  rtl/smie_pkg.sv \
  rtl/smie_regs_pkg.sv \
  rtl/smie_fifo.sv \
  rtl/smie_ram_1p.sv \
  rtl/smie_keystore_keyuse.sv \
  rtl/smie_keystore.sv \
  rtl/smie_regs_cmd.sv \
  rtl/smie_regs.sv \
  rtl/chk/smie_keystore_chk.sv \
  rtl/chk/smie_keystore_bind.sv \
  rtl/chk/smie_regs_chk.sv \
  rtl/chk/smie_regs_cmd_chk.sv \
  rtl/chk/smie_regs_bind.sv

# name:top:parameters, the minimal build has no search copy
KEYSTORE_TBS := \
  smie_keystore_tb:smie_keystore_tb: \
  smie_keystore_tb_minimal:smie_keystore_tb:-GHAS_SEARCH=0 \
  smie_regs_tb:smie_regs_tb: \
  smie_regs_tb_minimal:smie_regs_tb:-GMINIMAL=1
KEYSTORE_NAMES := $(foreach tb,$(KEYSTORE_TBS),$(word 1,$(subst :, ,$(tb))))

# the testbenches are not held to the rtl lint rules
KEYSTORE_VFLAGS = --assert $(VERILATOR_SHORT_CXX) --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style $(COV_FLAGS)

define keystore_tb_rule
$(KEYSTORE_BUILD)/$(1)/V$(1): dv/unit/keystore/$(2).sv $(KEYSTORE_RTL) mk/keystore.mk $(COV_VLT)
	@mkdir -p $(KEYSTORE_BUILD)/$(1)
	@$(call cpu_time,test-keystore) $(VERILATE) $(KEYSTORE_VFLAGS) --Mdir $(KEYSTORE_BUILD)/$(1) \
	  --top-module $(2) $(3) -o V$(1) $(KEYSTORE_RTL) dv/unit/keystore/$(2).sv
	@+$(call cpu_time,test-keystore) $(call model_cxx,$(KEYSTORE_BUILD)/$(1),$(2),$(MODEL_CXX_SHORT))
endef

$(foreach tb,$(KEYSTORE_TBS),$(eval $(call keystore_tb_rule,$(word 1,$(subst :, ,$(tb))),$(word 2,$(subst :, ,$(tb))),$(word 3,$(subst :, ,$(tb))))))

.PHONY: test-keystore
test-keystore: $(foreach tb,$(KEYSTORE_NAMES),$(KEYSTORE_BUILD)/$(tb)/V$(tb))
	@mkdir -p $(COV_DATA)
	@status=0; pass=0; fail=0; \
	for tb in $(KEYSTORE_NAMES); do \
	  log=$(KEYSTORE_BUILD)/$$tb.log; \
	  $(KEYSTORE_BUILD)/$$tb/V$$tb +verilator+rand+reset+2 +verilator+seed+$(KEYSTORE_SEED) \
	    $(call cov_file,$$tb) >$$log 2>&1 || status=1; \
	  cat $$log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  if [ -z "$$line" ]; then fail=$$((fail + 1)); status=1; \
	  else pass=$$((pass + $${line%% *})); fail=$$((fail + $$(echo $$line | cut -d' ' -f3))); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$status -eq 0 ] && [ $$fail -eq 0 ]

# one testbench (ONE_TEST, one of KEYSTORE_NAMES) on one seed, ending at its first failing check
.PHONY: test-keystore-build test-keystore-one test-keystore-list
test-keystore-build: $(foreach tb,$(or $(ONE_TEST),$(KEYSTORE_NAMES)),$(KEYSTORE_BUILD)/$(tb)/V$(tb))

test-keystore-one: $(KEYSTORE_BUILD)/$(ONE_TEST)/V$(ONE_TEST)
	@$(KEYSTORE_BUILD)/$(ONE_TEST)/V$(ONE_TEST) +verilator+rand+reset+2 +verilator+seed+$(ONE_SEED) \
	  +stop_at_failure +verilator+coverage+file+/dev/null

test-keystore-list:
	@for tb in $(KEYSTORE_NAMES); do echo "$$tb $(KEYSTORE_SEED)"; done
