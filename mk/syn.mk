SYN_BUILD = $(BUILD)/syn
SYN_CORES ?= 2
SYN_UNIT ?= smie_mac
# units under 50,000 cells are laid out whole (one ingress port stands for the four), and the larger
# ones through their parts (pnr-parts)
SYN_PNR_UNITS ?= smie_maint smie_init smie_faultq smie_scrub smie_rverify smie_dnport smie_regs \
  smie_keystore smie_wpath smie_ingress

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

.PHONY: synth synth-unit pnr pnr-parts syn-flow-home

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
	python3 syn/stitch.py --glue $(SYN_RESULTS)/smie_top_glue/1_2_yosys.v \
	  $(foreach u,$(SYN_TOP_UNITS),--unit $(SYN_RESULTS)/$(u)/1_2_yosys.v) \
	  $(foreach p,$(SYN_PORTS),--unit $(SYN_RESULTS)/smie_ingress_port$(p)/1_2_yosys.v=smie_ingress_port$(p) \
	    '--bind=g_ingress[$(p)].u_ingress=smie_ingress_port$(p)') \
	  --out $(SYN_RESULTS)/smie_top/1_2_yosys.v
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
	$(SYN_FLOW) SMIE_UNIT=smie_top SMIE_BLACKBOXES="$(SYN_TOP_UNITS) smie_ingress" FLOW_VARIANT=smie_top_glue \
	  $(SYN_RESULTS)/smie_top_glue/1_2_yosys.v

syn-variant-smie_ingress_port%:
	$(SYN_FLOW) SMIE_UNIT=smie_ingress SMIE_PORT=$* FLOW_VARIANT=smie_ingress_port$* synth

syn-variant-%:
	$(SYN_FLOW) SMIE_UNIT=$* FLOW_VARIANT=$* synth

# one unit, synthesized and timed before placement
synth-unit: syn-flow-home
	@mkdir -p $(SYN_BUILD)
	$(SYN_FLOW) SMIE_UNIT=$(SYN_UNIT) FLOW_VARIANT=$(SYN_UNIT) synth
	$(call syn_checks,$(SYN_UNIT))

# Parts of the units past 50,000 cells, each a name followed by its module and parameters. The
# AES stages are a g_block stage of the MAC (four lanes, a middle round) and a last stage of the
# tweak and search pipelines (one lane, round 10), each with its own key step.
SYN_PARTS ?= aes_block aes_last sbox_round sbox_key optable_merge optable_wake optable_lists \
  arb_group arb_source
SYN_PART_aes_block = smie_syn_aes_stage ROUND 1 LANES 4
SYN_PART_aes_last = smie_syn_aes_stage ROUND 10 LANES 1
SYN_PART_sbox_round = smie_syn_sbox BYTES 16
SYN_PART_sbox_key = smie_syn_sbox BYTES 4
SYN_PART_optable_merge = smie_optable_merge
SYN_PART_optable_wake = smie_optable_wake
SYN_PART_optable_lists = smie_optable_lists
SYN_PART_arb_group = smie_arb_group
SYN_PART_arb_source = smie_arb_source
syn_unit = $(or $(word 1,$(SYN_PART_$(1))),$(1))
syn_params = $(wordlist 2,$(words $(SYN_PART_$(1))),$(SYN_PART_$(1)))

# every run, whether it completed or not, is read back by syn/pnr_report.py, which fails on a
# missing report or a line it cannot read
define syn_pnr_runs
	@mkdir -p $(SYN_BUILD); failed=0; \
	for variant in $(1); do \
	  $(MAKE) --no-print-directory pnr-variant-$$variant || failed=1; \
	done; \
	python3 syn/pnr_report.py --work $(abspath $(SYN_BUILD)) $(1) || failed=1; \
	exit $$failed
endef

# whole units through routing and extraction, then slack, drc and routing checks
pnr: syn-flow-home
	$(call syn_pnr_runs,$(SYN_PNR_UNITS))

# the parts of the large units, the same way
pnr-parts: syn-flow-home
	$(call syn_pnr_runs,$(SYN_PARTS))

pnr-variant-%:
	@echo "pnr $*"
	@rm -f $(SYN_REPORTS)/$*/smie_check_final.txt
	@$(SYN_FLOW) SMIE_UNIT=$(call syn_unit,$*) SMIE_PARAMS="$(call syn_params,$*)" FLOW_VARIANT=$* \
	  $(SYN_LOG)/$*/6_report.log $(SYN_RESULTS)/$*/6_final.sdc || \
	  { echo "pnr: $* did not complete the flow"; exit 1; }
	@$(SYN_FLOW) SMIE_UNIT=$(call syn_unit,$*) SMIE_PARAMS="$(call syn_params,$*)" FLOW_VARIANT=$* \
	  SMIE_CHECK_STAGE=final $(SYN_CHECK)
