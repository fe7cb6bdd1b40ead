# Every unit is laid out: those under 50,000 cells whole (one ingress port stands for the four),
# the larger ones through the parts below, and the top-level glue through its reset synchronizer.
SYN_PNR_UNITS ?= smie_maint smie_init smie_faultq smie_scrub smie_rverify smie_dnport smie_regs \
  smie_keystore smie_wpath smie_ingress

.PHONY: pnr pnr-parts

# Parts of the units past 50,000 cells, each a name followed by its module and parameters. The
# AES stages are a g_block stage of the MAC (four lanes, a middle round) and a last stage of the
# tweak and search pipelines (one lane, round 10), each with its own key step. The ready lists
# keep all 256 entries but only the 129 lists of an eight-slot table, because the 1,025 lists of
# the full size come to about 200,000 cells. The MAC's final stages f1 (lane sum and K2 whitening
# into round 1) and f10 (round 10 into the tag compare) are laid out together with real S-boxes.
SYN_PARTS ?= aes_block aes_last mac_final sbox_round sbox_key optable_merge optable_wake \
  optable_lists arb_group arb_source optable_small arb_small search_jobs search_ctrl search_feed \
  search_ahead search_rest mac_rest tweak_rest rst_sync
SYN_PNR_RUNS ?= $(SYN_PNR_UNITS) $(SYN_PARTS)
SYN_PART_aes_block = smie_syn_aes_stage ROUND 1 LANES 4
SYN_PART_aes_last = smie_syn_aes_stage ROUND 10 LANES 1
SYN_PART_mac_final = smie_syn_mac_final
SYN_PART_sbox_round = smie_syn_sbox BYTES 16
SYN_PART_sbox_key = smie_syn_sbox BYTES 4
SYN_PART_optable_merge = smie_optable_merge
SYN_PART_optable_wake = smie_optable_wake
SYN_PART_optable_lists = smie_optable_lists LISTS 129 ENTRIES 256
SYN_PART_arb_group = smie_arb_group
SYN_PART_arb_source = smie_arb_source
SYN_PART_search_jobs = smie_search_jobs
SYN_PART_search_ctrl = smie_search_ctrl
SYN_PART_search_feed = smie_search_feed
SYN_PART_search_ahead = smie_search_ahead

# The op table and the arbiter whole, at sizes that keep every structure of the full size. The
# arbiter takes no fewer than 16 slots, two groups of eight.
SYN_PART_optable_small = smie_optable
SYN_DEFINES_optable_small = SMIE_NUM_OPS=32 SMIE_NUM_SLOTS=8
SYN_PART_arb_small = smie_arb
SYN_DEFINES_arb_small = SMIE_NUM_SLOTS=16

# The MAC and the tweak outside their S-boxes, and the run-ahead pipeline of the search. Every
# S-box is a stand-in that passes its byte through, so a path through a round misses the S-box
# delay, which the S-box parts time instead. The MAC remainder stays far past 50,000 cells,
# because its 23,000 pipeline flops take their enables as two gates each.
SYN_STANDINS_SBOX = smie_sbox
SYN_PART_mac_rest = smie_mac
SYN_STANDINS_mac_rest = $(SYN_STANDINS_SBOX)
SYN_PART_tweak_rest = smie_tweak
SYN_STANDINS_tweak_rest = $(SYN_STANDINS_SBOX)
SYN_STANDINS_search_ahead = $(SYN_STANDINS_SBOX)

# The search whole outside its S-boxes, which alone holds its compare stage.
SYN_PART_search_rest = smie_search
SYN_STANDINS_search_rest = $(SYN_STANDINS_SBOX)

# The top-level glue is the reset synchronizer and constant ties.
SYN_PART_rst_sync = smie_rst_sync

# Parts with many ports for their logic get a larger die, so that the pins fit on its edge.
SYN_UTIL_optable_wake = 20
SYN_UTIL_search_ctrl = 20

# The register file macros of the write path (29) and the read verifier (16) have 512-bit buses
# and congest global routing at the default utilization unless a script places them. Their dies
# stay under about 30,000 um^2, because the detailed router's memory grows with the die area.
SYN_UTIL_smie_rverify = 25
SYN_UTIL_smie_wpath = 45

# Detailed routing takes memory in step with the die area, and the dies of the MAC and search
# remainders at 40% ran out of 23 GB. Their global routing used 16% and 22% of the routing
# resources there, so they are placed denser.
SYN_UTIL_mac_rest = 65
SYN_DENSITY_mac_rest = 0.75
SYN_UTIL_search_rest = 65
SYN_DENSITY_search_rest = 0.75

# The reset synchronizer, a few cells, gets the die of the flow's smallest ASAP7 design, because
# a die sized from the utilization has too few rows to place its flops.
SYN_DIE_rst_sync = 0 0 16.2 16.2
SYN_CORE_rst_sync = 1.08 1.08 15.12 15.12

# runs whose macros are placed by a script of their own rather than by the macro placer
SYN_MACROS_smie_rverify = syn/macros_smie_rverify.tcl
SYN_MACROS_smie_wpath = syn/macros_smie_wpath.tcl

# Runs whose hold slack at BC came out negative after detailed routing, with the flow's repair at
# no margin, repair hold at the clock tree and global routing stages with this margin in ps, so
# that the routed wires leave the slack positive. Their setup slack is many times the margin. The
# write path takes the margin before routing, because its slack after global routing was 0.02 ps.
SYN_HOLD_smie_keystore = 20
SYN_HOLD_smie_rverify = 20
SYN_HOLD_smie_wpath = 20
SYN_HOLD_tweak_rest = 20

# Runs whose setup slack at WC came out a few ps short after detailed routing repair setup at the
# clock tree and global routing stages with this margin in ps, for the slack the routed wires take.
SYN_SETUP_arb_small = 50

# Runs whose detailed routing comes within a few GB of 24 GB at five threads run on at most this
# many, as arb_small ran out of memory at eight.
SYN_CORES_arb_small = 5

syn_unit = $(or $(word 1,$(SYN_PART_$(1))),$(1))
syn_params = $(wordlist 2,$(words $(SYN_PART_$(1))),$(SYN_PART_$(1)))
pnr_vars = SMIE_UNIT=$(call syn_unit,$(1)) SMIE_PARAMS="$(call syn_params,$(1))" \
  SMIE_DEFINES="$(SYN_DEFINES_$(1))" SMIE_STANDINS="$(SYN_STANDINS_$(1))" FLOW_VARIANT=$(1) \
  $(if $(SYN_UTIL_$(1)),CORE_UTILIZATION=$(SYN_UTIL_$(1))) \
  $(if $(SYN_DENSITY_$(1)),PLACE_DENSITY=$(SYN_DENSITY_$(1))) \
  $(if $(SYN_DIE_$(1)),CORE_UTILIZATION= DIE_AREA="$(SYN_DIE_$(1))" CORE_AREA="$(SYN_CORE_$(1))") \
  $(if $(SYN_HOLD_$(1)),HOLD_SLACK_MARGIN=$(SYN_HOLD_$(1))) \
  $(if $(SYN_SETUP_$(1)),SETUP_SLACK_MARGIN=$(SYN_SETUP_$(1))) \
  $(if $(SYN_CORES_$(1)),NUM_CORES=$(shell echo $$(( $(SYN_CORES) < $(SYN_CORES_$(1)) ? $(SYN_CORES) : $(SYN_CORES_$(1)) )))) \
  $(if $(SYN_MACROS_$(1)),MACRO_PLACEMENT_TCL=$(abspath $(SYN_MACROS_$(1))))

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

# every run through routing and extraction, then slack, drc and routing checks
pnr: syn-flow-home
	$(call syn_pnr_runs,$(SYN_PNR_RUNS))

# the parts alone
pnr-parts: syn-flow-home
	$(call syn_pnr_runs,$(SYN_PARTS))

pnr-variant-%:
	@echo "pnr $*"
	@rm -f $(SYN_REPORTS)/$*/smie_check_final.txt
	@$(SYN_FLOW) $(call pnr_vars,$*) $(SYN_LOG)/$*/6_report.log $(SYN_RESULTS)/$*/6_final.sdc || \
	  { echo "pnr: $* did not complete the flow"; exit 1; }
	@$(SYN_FLOW) $(call pnr_vars,$*) SMIE_CHECK_STAGE=final $(SYN_CHECK)

# synthesis of one layout run alone, for its cell and macro count before the layout
pnr-synth-%: syn-flow-home
	@mkdir -p $(SYN_BUILD)
	$(SYN_FLOW) $(call pnr_vars,$*) synth
	$(SYN_FLOW) $(call pnr_vars,$*) SMIE_CHECK_STAGE=synth $(SYN_CHECK)
