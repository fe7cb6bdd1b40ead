SYN_BUILD = $(BUILD)/syn
SYN_CORES ?= 2
SYN_UNIT ?= smie_mac
# units under 40,000 cells are laid out whole, and the larger ones (mac, tweak, arb, optable) are timed after synthesis only
SYN_PNR_UNITS ?= smie_faultq smie_dnport smie_regs smie_rverify smie_ingress smie_wpath smie_keystore

# the flow gets a clean make environment so that top-level variables stay out
SYN_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -C "$$FLOW_HOME" \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(SYN_BUILD)) NUM_CORES=$(SYN_CORES)
SYN_CHECK = run RUN_SCRIPT=$(abspath syn/check.tcl) RUN_LOG_NAME_STEM=smie_check
SYN_LOG = $(abspath $(SYN_BUILD))/logs/asap7/smie
SYN_RESULTS = $(abspath $(SYN_BUILD))/results/asap7/smie
SYN_REPORTS = $(abspath $(SYN_BUILD))/reports/asap7/smie

# memory check, then slack, cells, area and worst paths. Both always run, and either fails the target
define syn_checks
	@status=0; \
	python3 syn/check_memories.py $(SYN_RESULTS)/$(1)/mem.json syn/flop_arrays.txt \
	  $(SYN_REPORTS)/$(1)/smie_memories.txt || status=1; \
	$(SYN_FLOW) SMIE_UNIT=$(1) FLOW_VARIANT=$(1) SMIE_CHECK_STAGE=synth $(SYN_CHECK) || status=1; \
	exit $$status
endef

.PHONY: synth synth-unit pnr syn-flow-home

syn-flow-home:
	@if [ -z "$$FLOW_HOME" ] || [ ! -f "$$FLOW_HOME/Makefile" ]; then \
	  echo "syn: FLOW_HOME must name the flow directory of OpenROAD-flow-scripts"; exit 1; \
	fi

# full-size design, synthesized and timed before placement
synth: syn-flow-home
	@mkdir -p $(SYN_BUILD)
	$(SYN_FLOW) SMIE_UNIT=smie_top FLOW_VARIANT=smie_top synth
	$(call syn_checks,smie_top)

# one unit, synthesized and timed before placement
synth-unit: syn-flow-home
	@mkdir -p $(SYN_BUILD)
	$(SYN_FLOW) SMIE_UNIT=$(SYN_UNIT) FLOW_VARIANT=$(SYN_UNIT) synth
	$(call syn_checks,$(SYN_UNIT))

# each unit through routing and extraction, then slack, drc and routing checks
pnr: syn-flow-home
	@mkdir -p $(SYN_BUILD); failed=0; \
	for unit in $(SYN_PNR_UNITS); do \
	  echo "pnr $$unit"; \
	  rm -f $(SYN_BUILD)/reports/asap7/smie/$$unit/smie_check_final.txt; \
	  if ! $(SYN_FLOW) SMIE_UNIT=$$unit FLOW_VARIANT=$$unit $(SYN_LOG)/$$unit/6_report.log $(SYN_RESULTS)/$$unit/6_final.sdc; then \
	    echo "pnr: $$unit did not complete the flow"; failed=1; continue; \
	  fi; \
	  $(SYN_FLOW) SMIE_UNIT=$$unit FLOW_VARIANT=$$unit SMIE_CHECK_STAGE=final $(SYN_CHECK) || failed=1; \
	done; \
	grep -h . $(foreach unit,$(SYN_PNR_UNITS),$(SYN_BUILD)/reports/asap7/smie/$(unit)/smie_check_final.txt) 2>/dev/null; \
	exit $$failed
