DV_BUILD = $(BUILD)/dv
DV_RTL_F ?= $(RTL_F)
DV_TB_F := dv/tb/smie_tb.f
DV_CHK_ARGS = $(if $(wildcard $(CHK_F)),-f $(CHK_F))
DV_SRCS = $(wildcard rtl/*.sv rtl/*.f rtl/chk/*.sv dv/tb/*.sv dv/tb/*.svh dv/tb/*.f)

# every top-level test with its seed, run on the default build
DV_TESTS := model_vectors:1 \
  top_port0:11 top_port1:12 top_port2:13 top_port3:14 \
  top_random_mixed:21 top_random_init:22 \
  top_read_after_write:31 top_read_behind_write:32 top_bit_flip:33 top_fault_overflow:34 \
  top_unbound_slot:35 top_burst:36 top_key_reload:37 top_partial_write:38 top_w_dep_read:39 \
  top_unbound_first_cycle:40 top_bind_refused:41 top_release_rebind:42 top_refused_between:43 \
  top_release_busy:44 top_pwrite_progress:45 top_reset_mid:46 top_first_cycle:47 top_dn_error:48 \
  top_maint_cmds:49 \
  top_init_range:101 top_init_race:102 top_init_two_pages:103 top_init_release:104 \
  top_init_rate:105 top_scrub_fault:106 top_scrub_overflow:107 top_scrub_order:108 \
  top_keyload_scrub:109 top_scrub_release:110 top_scrub_regs:111 top_reset_maint:112 \
  top_init_keyload:113 top_scrub_race:114 \
  top_throughput:51 top_latency:52 top_keyload_rready_stall:53 top_fairness:54 \
  top_latency_mixed:57 top_latency_reorder:58 top_refusal_flood_release:316 \
  top_latency_held:59 top_latency_held_burst:60 top_latency_held_pairs:318 \
  top_release_backpressure:320 top_release_bursts:321 \
  top_throughput_pool:55 top_hot_line:56 top_fairness_debt:197 \
  top_model_m1:71 top_model_m2:72 top_model_m3:73 top_model_m4:74 top_model_p1:75 \
  top_model_p2:76 top_model_p3:77 top_model_p4:78 top_model_p5:79 top_model_p6:80 \
  top_model_m5:81 top_model_m6:82 top_search_stale:83 top_search_fix:84 top_search_dn_error:85 \
  top_search_w1_time:86 top_search_w2_time:87 top_search_w2_none:88 top_search_two_domains:89 \
  top_search_eight_domains:90 top_search_cmd_status:91 top_search_ambiguous:92 \
  top_search_stale_key:93 top_search_stale_release:94 top_search_not_stale:95 top_search_reset:96 \
  top_soak:130 top_soak_reset:132 top_dn_exact:134 top_burst_wire:136 top_wlast_free:143 \
  top_cap_hold:138 top_cmd_busy:139 top_fault_irq:140 top_time_wrap:141 top_id_spacing:142 \
  top_search_wback_isolation:150 top_release_maint_pending:151 top_search_release_wait:152 \
  top_model_m7:145 top_model_m8:144 top_model_m10:146 \
  top_drops_saturate:150 top_fault_same_cycle:151 top_keyload_same_drain:152 top_optable_full:153 \
  top_fault_rebind:154 top_search_fixed_wait_load:160 \
  top_release_rebind_now:161 top_write_cap_b:162 top_search_wback_keyload:163 \
  top_search_wback_b_held:164 \
  top_reg_map:170 top_page_isolation:171 top_reset_state:172 top_keyload_queued:173 \
  top_dn_resp_codes:174 top_search_stale_sources:175 top_refuse_mark:176 \
  top_axi_bursts:190 top_axi_fields:191 top_axi_trackers:192 top_axi_id_order:193 \
  top_axi_backpressure:194 top_search_lanes:195 top_key_staging:196 \
  top_rate_one_class:302 top_rate_weights:303 top_refusal_flood:304 top_maint_weight:305 \
  top_refusal_share:301 top_cap_return:306 top_refusal_debt:307 top_refusal_closing:308 \
  top_cap_slots:309 top_cap_slots_return:318 top_write_share:315 top_cap_partial_share:317 \
  top_cap_random:319 top_cap_random_change:320 \
  top_back_to_back:198 top_wready_wvalid:199 top_axi_comb_paths:200 \
  top_order_hot_pool:311 top_order_same_cycle:312

# the minimal build runs the data path and maintenance command tests again
DV_TESTS_MINIMAL := top_port0:61 top_random_mixed:62 top_bit_flip:63 top_partial_write:64 \
  top_key_reload:65 top_reset_mid:66 top_first_cycle:67 \
  top_maint_cmds:121 top_init_range:122 top_scrub_regs:123 top_search_unsupported:124 \
  top_soak:131 top_soak_reset:133 top_dn_exact:135 top_burst_wire:137 top_release_maint_pending:153 \
  top_drops_saturate:155 top_fault_same_cycle:156 top_keyload_same_drain:157 \
  top_optable_full:158 top_fault_rebind:159 \
  top_reg_map:180 top_page_isolation:181 top_reset_state:182 top_keyload_queued:183 \
  top_dn_resp_codes:184 top_refuse_mark:185 top_back_to_back:186 \
  top_wready_wvalid:187 top_axi_comb_paths:188 \
  top_order_same_cycle:313

.PHONY: tb-build test-top

# Warnings do not stop the test build, because the lint target owns them. The model carries the
# coverage counters, so that the test runs are also the coverage runs
$(DV_BUILD)/%/smie_tb: $(DV_SRCS) $(COV_VLT)
	@mkdir -p $(DV_BUILD)/$*
	@$(call cpu_time,test-top) $(VERILATE) --assert $(VERILATOR_TOP_CXX) \
	  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique --timescale 1ns/1ps \
	  $(COV_FLAGS) -f $(DV_RTL_F) $(DV_CHK_ARGS) -Idv/tb -f $(DV_TB_F) --top-module smie_tb_top \
	  $(PARAMS_$*) --Mdir $(DV_BUILD)/$*/obj -o ../smie_tb
	@+$(call cpu_time,test-top) $(call model_cxx,$(DV_BUILD)/$*/obj,smie_tb_top,$(MODEL_CXX_FAST))

tb-build: $(DV_BUILD)/default/smie_tb $(DV_BUILD)/minimal/smie_tb

# one full weight 3 correction at the top level, about 22.3 million cycles, outside CI
.PHONY: search-w3-top
search-w3-top: $(DV_BUILD)/default/smie_tb
	@mkdir -p $(DV_BUILD)/logs
	$(DV_BUILD)/default/smie_tb +TEST=top_search_w3_time +SEED=97 +verilator+seed+97 \
	  +verilator+rand+reset+2 +verilator+coverage+file+/dev/null | tee $(DV_BUILD)/logs/search_w3.log
	@grep -q "^PASS top_search_w3_time" $(DV_BUILD)/logs/search_w3.log

# the initializer and scrubber tests on the default build, the test of their planted faults. The
# run ends at the first failing test, because a fault that stalls the initializer would otherwise
# take every later test to its cycle watchdog
DV_TESTS_MAINT := $(filter top_init_% top_scrub_% top_keyload_scrub:% top_reset_maint:% \
  top_maint_cmds:%,$(DV_TESTS))

.PHONY: test-maint
test-maint: $(DV_BUILD)/default/smie_tb
	@mkdir -p $(DV_BUILD)/logs
	@for t in $(DV_TESTS_MAINT); do \
	  name=$${t%%:*}; seed=$${t##*:}; log=$(DV_BUILD)/logs/maint_$$name.log; \
	  $(DV_BUILD)/default/smie_tb +TEST=$$name +SEED=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 +verilator+coverage+file+/dev/null >$$log 2>&1; \
	  if grep -q "^PASS $$name" $$log; then echo "PASS $$name"; \
	  else echo "FAIL $$name (log $$log)"; break; fi; \
	done | tee $(DV_BUILD)/logs/maint_summary.txt
	@pass=$$(grep -c '^PASS' $(DV_BUILD)/logs/maint_summary.txt); \
	  fail=$$(grep -c '^FAIL' $(DV_BUILD)/logs/maint_summary.txt); \
	  echo "$$pass passed, $$fail failed"; test $$fail -eq 0

# one line per test, then the totals. A test without a PASS line has failed. A failing test listed
# in the failing section of dv/known_issues.txt does not fail the target, and a listed test that
# passes does, so that the list stays true
DV_KNOWN := dv/known_issues.txt

# the longest tests start first and the minimal build next, so that the short default tests fill
# the last slots
DV_FIRST := top_search_two_domains top_search_w2_time top_search_w2_none top_time_wrap top_init_rate \
  top_drops_saturate \
  top_throughput top_soak top_throughput_pool top_soak_reset top_latency top_fairness \
  top_fairness_debt top_hot_line top_rate_weights top_refusal_flood top_cap_return \
  top_refusal_debt top_refusal_closing top_cap_slots top_cap_slots_return top_write_share \
  top_cap_partial_share top_cap_random top_cap_random_change
DV_TESTS_FIRST = $(foreach name,$(DV_FIRST),$(filter $(name):%,$(DV_TESTS)))
DV_TESTS_REST = $(filter-out $(addsuffix :%,$(DV_FIRST)),$(DV_TESTS))

# configuration, test and seed of every run, in the order they start
.PHONY: test-top-list test-top-prepare test-top-report
test-top-list:
	@for t in $(DV_TESTS_FIRST); do echo "default $${t%%:*} $${t##*:}"; done
	@for t in $(DV_TESTS_MINIMAL); do echo "minimal $${t%%:*} $${t##*:}"; done
	@for t in $(DV_TESTS_REST); do echo "default $${t%%:*} $${t##*:}"; done

# the known failing tests, and no log or result left from an earlier run
test-top-prepare:
	@mkdir -p $(DV_BUILD)/logs $(COV_DATA)
	@rm -f $(DV_BUILD)/logs/*.log $(DV_BUILD)/logs/*.result $(COV_DATA)/default_*.dat \
	  $(COV_DATA)/minimal_*.dat
	@awk '/^\[/ { section = $$0; next } section == "[failing]" && NF >= 2 { print }' \
	  $(wildcard $(DV_KNOWN)) /dev/null >$(DV_BUILD)/logs/known.txt

# one test: its log, its result lines beside the log, and its coverage counters
DV_RUN = scripts/run_top_test.sh $(DV_BUILD) $(COV_DATA)

# the result lines of every test in list order, then the totals
test-top-report:
	@$(MAKE) -s test-top-list | while read cfg name seed; do \
	  cat $(DV_BUILD)/logs/$${cfg}_$$name.result 2>/dev/null || echo "FAIL $$cfg $$name (not run)"; \
	done >$(DV_BUILD)/logs/summary.txt
	@pass=$$(grep -c '^PASS\|^fixed, remove' $(DV_BUILD)/logs/summary.txt); \
	  fail=$$(grep -c '^FAIL' $(DV_BUILD)/logs/summary.txt); \
	  known=$$(grep -c '^known issue:' $(DV_BUILD)/logs/summary.txt); \
	  fixed=$$(grep -c '^fixed, remove' $(DV_BUILD)/logs/summary.txt); \
	  cat $(DV_BUILD)/logs/summary.txt; \
	  echo "$$known known issues failed, $$fixed listed tests passed"; \
	  echo "$$pass passed, $$fail failed"; test $$fail -eq 0 && test $$fixed -eq 0

test-top: tb-build test-top-prepare
	@$(MAKE) -s test-top-list | xargs -P $(JOBS) -L 1 $(DV_RUN)
	@$(MAKE) -s test-top-report

# one test of the default build, for planted faults (ONE_TEST, ONE_SEED), ended at its first error
.PHONY: test-maint-build test-maint-one test-maint-list
test-maint-build: $(DV_BUILD)/default/smie_tb

test-maint-one: $(DV_BUILD)/default/smie_tb
	@mkdir -p $(DV_BUILD)/logs
	@$(DV_BUILD)/default/smie_tb +TEST=$(ONE_TEST) +SEED=$(ONE_SEED) +verilator+seed+$(ONE_SEED) \
	  +verilator+rand+reset+2 +stop_at_failure +verilator+coverage+file+/dev/null \
	  | tee $(DV_BUILD)/logs/one_$(ONE_TEST)_$(ONE_SEED).log; \
	  grep -q "^PASS $(ONE_TEST)$$" $(DV_BUILD)/logs/one_$(ONE_TEST)_$(ONE_SEED).log

test-maint-list:
	@for t in $(DV_TESTS_MAINT); do echo "$${t%%:*} $${t##*:}"; done
