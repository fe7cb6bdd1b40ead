# units under 50,000 cells are laid out whole (one ingress port stands for the four), and the larger
# ones through their parts (pnr-parts)
SYN_PNR_UNITS ?= smie_maint smie_init smie_faultq smie_scrub smie_rverify smie_dnport smie_regs \
  smie_keystore smie_wpath smie_ingress

.PHONY: pnr pnr-parts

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
