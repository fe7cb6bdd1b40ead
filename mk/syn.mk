SYN_BUILD = $(BUILD)/syn
SYN_CORES ?= $(shell nproc)
SYN_UNIT ?= smie_mac

# the flow gets a clean make environment so that top-level variables stay out
SYN_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -C "$$FLOW_HOME" \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(SYN_BUILD)) NUM_CORES=$(SYN_CORES)
SYN_CHECK = run RUN_SCRIPT=$(abspath syn/check.tcl) RUN_LOG_NAME_STEM=smie_check
SYN_LOG = $(abspath $(SYN_BUILD))/logs/asap7/smie
SYN_RESULTS = $(abspath $(SYN_BUILD))/results/asap7/smie
SYN_REPORTS = $(abspath $(SYN_BUILD))/reports/asap7/smie

# The unit, parameters, defines and black boxes that syn/config.mk gives the flow for the flow
# variables $(1), read back by a make of its own and handed to syn/rtl_stamp.py with the command
# and stamp file $(2). Needs bash.
SYN_CONFIG = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -s --no-print-directory -f syn/config.mk \
  DESIGN_CONFIG=$(abspath syn/config.mk)
SYN_CONFIG_PRINT = 'syn-config: ; @printf "%s\n" "$$(DESIGN_NAME)" "$$(VERILOG_TOP_PARAMS)" \
  "$$(VERILOG_DEFINES)" "$$(SYNTH_BLACKBOXES)"'
syn_stamp = { read -r stamp_unit; read -r stamp_params; read -r stamp_defines; read -r stamp_blackboxes; } \
  < <($(SYN_CONFIG) $(1) --eval $(SYN_CONFIG_PRINT) syn-config) && \
  python3 syn/rtl_stamp.py $(2) --unit "$$stamp_unit" --params "$$stamp_params" \
  --defines "$$stamp_defines" --blackboxes "$$stamp_blackboxes"

# flow variables of a variant
SYN_GLUE_BLACKBOXES = $(SYN_TOP_UNITS) smie_ingress
syn_variant_vars = $(strip \
  $(if $(filter smie_ingress_port%,$(1)),SMIE_UNIT=smie_ingress SMIE_PORT=$(1:smie_ingress_port%=%), \
  $(if $(filter smie_top_glue,$(1)),SMIE_UNIT=smie_top SMIE_BLACKBOXES="$(SYN_GLUE_BLACKBOXES)",SMIE_UNIT=$(1))))

# Runs the flow target $(2) for variant $(1). The RTL stamp is taken from the tree before the flow
# starts and put beside the netlist once the flow has finished. A netlist whose stamp differs is
# synthesized again, because the flow goes by file times and would keep a netlist that missed an
# edit made while it ran.
define syn_run
	@mkdir -p $(SYN_RESULTS)/$(1)
	@$(call syn_stamp,$(call syn_variant_vars,$(1)),write --out $(SYN_RESULTS)/$(1)/smie_rtl_stamp.next)
	@if ! cmp -s $(SYN_RESULTS)/$(1)/smie_rtl_stamp.next $(SYN_RESULTS)/$(1)/smie_rtl_stamp.txt; then \
	  rm -f $(SYN_RESULTS)/$(1)/smie_rtl_stamp.txt $(SYN_RESULTS)/$(1)/1_1_yosys_canonicalize.rtlil; \
	fi
	$(SYN_FLOW) $(call syn_variant_vars,$(1)) FLOW_VARIANT=$(1) $(2)
	@mv $(SYN_RESULTS)/$(1)/smie_rtl_stamp.next $(SYN_RESULTS)/$(1)/smie_rtl_stamp.txt
endef

# memory check, then slack, cells, area and worst paths. Both always run, and either fails the target
define syn_checks
	@status=0; \
	python3 syn/check_memories.py $(SYN_RESULTS)/$(1)/mem.json syn/flop_arrays.txt \
	  $(SYN_REPORTS)/$(1)/smie_memories.txt || status=1; \
	$(SYN_FLOW) SMIE_UNIT=$(1) FLOW_VARIANT=$(1) SMIE_CHECK_STAGE=synth $(SYN_CHECK) || status=1; \
	exit $$status
endef

.PHONY: synth synth-unit syn-flow-home

syn-flow-home:
	@if [ -z "$$FLOW_HOME" ] || [ ! -f "$$FLOW_HOME/Makefile" ]; then \
	  echo "syn: FLOW_HOME must name the flow directory of OpenROAD-flow-scripts"; exit 1; \
	fi

# full-size design, synthesized and timed before placement. Every unit of smie_top is synthesized
# alone (the four ingress ports once each, as they differ in PORT), the top level is synthesized
# with the units as black boxes, and syn/stitch.py joins the netlists for timing as one design
SYN_TOP_UNITS = smie_maint smie_init smie_scrub smie_search smie_optable smie_arb smie_keystore \
  smie_tweak smie_mac smie_dnport smie_wpath smie_rverify smie_faultq smie_regs
SYN_PORTS = 0 1 2 3
SYN_VARIANTS = $(SYN_TOP_UNITS) $(foreach p,$(SYN_PORTS),smie_ingress_port$(p)) smie_top_glue
SYN_JOBS ?= 4

synth: syn-flow-home
	@mkdir -p $(SYN_BUILD)
	$(MAKE) --no-print-directory -k -j$(SYN_JOBS) $(addprefix syn-variant-,$(SYN_VARIANTS))
	@mkdir -p $(SYN_RESULTS)/smie_top $(SYN_REPORTS)/smie_top
	@rm -f $(SYN_RESULTS)/smie_top/smie_rtl_stamp.txt
	python3 syn/stitch.py --glue $(SYN_RESULTS)/smie_top_glue/1_2_yosys.v \
	  $(foreach u,$(SYN_TOP_UNITS),--unit $(SYN_RESULTS)/$(u)/1_2_yosys.v) \
	  $(foreach p,$(SYN_PORTS),--unit $(SYN_RESULTS)/smie_ingress_port$(p)/1_2_yosys.v=smie_ingress_port$(p) \
	    '--bind=g_ingress[$(p)].u_ingress=smie_ingress_port$(p)') \
	  --out $(SYN_RESULTS)/smie_top/1_2_yosys.v
	@$(call syn_stamp,SMIE_UNIT=smie_top,stitch $(foreach v,$(SYN_VARIANTS),--part $(SYN_RESULTS)/$(v)/smie_rtl_stamp.txt) \
	  --out $(SYN_RESULTS)/smie_top/smie_rtl_stamp.txt)
	cp syn/constraint.sdc $(SYN_RESULTS)/smie_top/1_2_yosys.sdc
	$(SYN_FLOW) SMIE_UNIT=smie_top FLOW_VARIANT=smie_top do-1_synth
	@status=0; \
	for variant in $(SYN_VARIANTS); do \
	  python3 syn/check_memories.py $(SYN_RESULTS)/$$variant/mem.json syn/flop_arrays.txt \
	    $(SYN_REPORTS)/$$variant/smie_memories.txt || status=1; \
	done; \
	$(SYN_FLOW) SMIE_UNIT=smie_top FLOW_VARIANT=smie_top SMIE_CHECK_STAGE=synth $(SYN_CHECK) || status=1; \
	exit $$status

.PHONY: syn-variant-smie_top_glue
syn-variant-smie_top_glue:
	$(call syn_run,smie_top_glue,$(SYN_RESULTS)/smie_top_glue/1_2_yosys.v)

syn-variant-%:
	$(call syn_run,$*,synth)

# one unit, synthesized and timed before placement
synth-unit: syn-flow-home
	@mkdir -p $(SYN_BUILD)
	$(call syn_run,$(SYN_UNIT),synth)
	$(call syn_checks,$(SYN_UNIT))
