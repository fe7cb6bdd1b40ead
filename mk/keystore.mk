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
  rtl/smie_regs.sv \
  rtl/chk/smie_keystore_chk.sv \
  rtl/chk/smie_keystore_bind.sv \
  rtl/chk/smie_regs_chk.sv \
  rtl/chk/smie_regs_bind.sv

# name:top:parameters, the minimal build has no search copy
KEYSTORE_TBS := \
  smie_keystore_tb:smie_keystore_tb: \
  smie_keystore_tb_minimal:smie_keystore_tb:-GHAS_SEARCH=0 \
  smie_regs_tb:smie_regs_tb: \
  smie_regs_tb_minimal:smie_regs_tb:-GMINIMAL=1
KEYSTORE_NAMES := $(foreach tb,$(KEYSTORE_TBS),$(word 1,$(subst :, ,$(tb))))

# the testbenches are not held to the rtl lint rules
KEYSTORE_VFLAGS := --binary --timing --assert -j $(JOBS) $(VERILATOR_SHORT_CXX) \
  --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style

define keystore_tb_rule
$(KEYSTORE_BUILD)/$(1)/V$(1): dv/unit/keystore/$(2).sv $(KEYSTORE_RTL) mk/keystore.mk
	@mkdir -p $(KEYSTORE_BUILD)/$(1)
	$(VERILATOR) $(KEYSTORE_VFLAGS) --Mdir $(KEYSTORE_BUILD)/$(1) --top-module $(2) $(3) \
	  -o V$(1) $(KEYSTORE_RTL) dv/unit/keystore/$(2).sv
endef

$(foreach tb,$(KEYSTORE_TBS),$(eval $(call keystore_tb_rule,$(word 1,$(subst :, ,$(tb))),$(word 2,$(subst :, ,$(tb))),$(word 3,$(subst :, ,$(tb))))))

.PHONY: test-keystore
test-keystore: $(foreach tb,$(KEYSTORE_NAMES),$(KEYSTORE_BUILD)/$(tb)/V$(tb))
	@status=0; pass=0; fail=0; \
	for tb in $(KEYSTORE_NAMES); do \
	  log=$(KEYSTORE_BUILD)/$$tb.log; \
	  $(KEYSTORE_BUILD)/$$tb/V$$tb +verilator+rand+reset+2 +verilator+seed+$(KEYSTORE_SEED) \
	    >$$log 2>&1 || status=1; \
	  cat $$log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  if [ -z "$$line" ]; then fail=$$((fail + 1)); status=1; \
	  else pass=$$((pass + $${line%% *})); fail=$$((fail + $$(echo $$line | cut -d' ' -f3))); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$status -eq 0 ] && [ $$fail -eq 0 ]
