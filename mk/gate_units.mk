# One top-level test per unit with that unit's synthesized netlist in place of its RTL and every
# other unit left as RTL. dv/gate/unit_wrapper.py renames the netlist module and gives it a wrapper
# with the RTL name and parameters. The four ingress ports share one RTL module, so their wrapper
# picks the netlist for its own PORT and a renamed RTL copy for the other three.
GATE_UNITS_BUILD = $(BUILD)/gate_units
GATE_UNITS = smie_maint smie_init smie_scrub smie_search smie_optable smie_arb smie_keystore \
  smie_tweak smie_mac smie_dnport smie_wpath smie_rverify smie_faultq smie_regs \
  smie_ingress_port0 smie_ingress_port1 smie_ingress_port2 smie_ingress_port3
GATE_UNITS_JOBS ?= 1
GATE_UNITS_TIMEOUT ?= 7200

# test and seed per unit, top_random_mixed where none is named
GATE_UNIT_TEST_smie_maint := top_maint_cmds:49
GATE_UNIT_TEST_smie_init := top_maint_cmds:49
GATE_UNIT_TEST_smie_scrub := top_maint_cmds:49
GATE_UNIT_TEST_smie_search := top_search_w1_time:86
gate_unit_test = $(or $(GATE_UNIT_TEST_$(1)),top_random_mixed:21)

# Bind files left out, because their checkers bind into the unit or its submodules or name its
# internal signals. smie_fifo_bind.sv stays in, because the netlists are flat and the binds reach
# only the FIFOs of the RTL units.
GATE_UNIT_NOBIND_smie_maint := smie_maint_bind.sv
GATE_UNIT_NOBIND_smie_init := smie_init_bind.sv
GATE_UNIT_NOBIND_smie_scrub := smie_scrub_bind.sv
GATE_UNIT_NOBIND_smie_search := smie_search_bind.sv
GATE_UNIT_NOBIND_smie_optable := smie_optable_bind.sv smie_top_bind.sv
GATE_UNIT_NOBIND_smie_arb := smie_arb_bind.sv
GATE_UNIT_NOBIND_smie_keystore := smie_keystore_bind.sv smie_top_bind.sv
GATE_UNIT_NOBIND_smie_tweak := smie_tweak_bind.sv smie_ram_1r1w_bind.sv
GATE_UNIT_NOBIND_smie_mac := smie_mac_bind.sv
GATE_UNIT_NOBIND_smie_dnport := smie_dnport_bind.sv smie_ram_1r1w_bind.sv
GATE_UNIT_NOBIND_smie_wpath := smie_wpath_bind.sv smie_ram_1r1w_bind.sv
GATE_UNIT_NOBIND_smie_rverify := smie_rverify_bind.sv smie_ram_1r1w_bind.sv
GATE_UNIT_NOBIND_smie_faultq := smie_faultq_bind.sv smie_ram_1r1w_bind.sv
GATE_UNIT_NOBIND_smie_regs := smie_regs_bind.sv
gate_unit_nobind = $(if $(filter smie_ingress_port%,$(1)),smie_ingress_bind.sv,$(GATE_UNIT_NOBIND_$(1)))

# the testbench leaves out its own hierarchical references into these units
GATE_UNIT_DEFINES_smie_search := -DSMIE_GATE_SEARCH
GATE_UNIT_DEFINES_smie_optable := -DSMIE_GATE_OPTABLE

# parameters of the synthesis run, which the wrapper checks
GATE_UNIT_PARAMS_smie_keystore := SMIE_HAS_SEARCH=1
GATE_UNIT_PARAMS_smie_regs := SMIE_HAS_SEARCH=1 SMIE_HAS_SCRUB=1
gate_unit_port = $(patsubst smie_ingress_port%,%,$(filter smie_ingress_port%,$(1)))
gate_unit_params = $(if $(call gate_unit_port,$(1)),PORT=$(call gate_unit_port,$(1)),$(GATE_UNIT_PARAMS_$(1)))

# The RTL part builds as make test builds it, with the dataflow optimizer off for the netlist. Port
# widths and pins of the unit instance are checked from the warnings at smie_top.
GATE_UNITS_VERILATOR = $(VERILATE) --assert -Wno-fatal -Wno-lint -Wno-style -Wwarn-WIDTH \
  -Wwarn-PINMISSING --x-initial unique --x-assign unique --timescale 1ns/1ps -fno-dfg
GATE_UNITS_CXX = OPT_FAST=-O0 OPT_SLOW=-O0 OBJCACHE=

.PHONY: gate-units
gate-units:
	@mkdir -p $(GATE_UNITS_BUILD)
	@status=0; \
	echo $(GATE_UNITS) | tr ' ' '\n' | \
	  xargs -P $(GATE_UNITS_JOBS) -I{} $(MAKE) -s --no-print-directory gate-unit-{} || status=1; \
	echo "gate-units summary"; \
	pass=0; fail=0; \
	for unit in $(GATE_UNITS); do \
	  line=$$(grep -h "^PASS gate_unit\|^FAIL gate_unit" $(GATE_UNITS_BUILD)/$$unit/result.txt 2>/dev/null); \
	  [ -n "$$line" ] || line="FAIL gate_unit $$unit: no result"; \
	  echo "$$line"; \
	  case "$$line" in PASS*) pass=$$((pass + 1));; *) fail=$$((fail + 1));; esac; \
	done; \
	for unit in $(GATE_UNITS); do \
	  [ -f $(GATE_UNITS_BUILD)/$$unit/times.txt ] && echo "$$unit: $$(cat $(GATE_UNITS_BUILD)/$$unit/times.txt)"; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$status -eq 0 ] && [ $$fail -eq 0 ]

gate-unit-%:
	@if [ -z "$$FLOW_HOME" ] || [ ! -d "$(GATE_CELL_DIR)" ]; then \
	  echo "gate: FLOW_HOME must name the flow directory of OpenROAD-flow-scripts"; exit 1; \
	fi
	@$(if $(filter $*,$(GATE_UNITS)),,echo "gate-unit: $* is not one of $(GATE_UNITS)"; exit 1)
	@set -o pipefail; \
	unit=$*; dir=$(GATE_UNITS_BUILD)/$$unit; module=$(call gate_module,$*); \
	test=$(firstword $(subst :, ,$(call gate_unit_test,$*))); \
	seed=$(lastword $(subst :, ,$(call gate_unit_test,$*))); \
	netlist=$(GATE_RESULTS)/$$unit/1_2_yosys.v; \
	fail() { echo "FAIL gate_unit $$unit $$test: $$1" | tee $$dir/result.txt; exit 1; }; \
	rm -rf $$dir; mkdir -p $$dir; \
	[ -f $$netlist ] || fail "no netlist at $$netlist"; \
	$(call gate_stamp,$(call syn_variant_vars,$*),$(GATE_RESULTS)/$$unit/smie_rtl_stamp.txt) || \
	  fail "$${stamp_reason#rtl_stamp: }"; \
	\
	rtl_copy=""; rtl_arg=""; \
	if [ $$module = smie_ingress ]; then \
	  sed 's/^module smie_ingress$$/module smie_ingress_rtl/' rtl/smie_ingress.sv >$$dir/smie_ingress_rtl.sv; \
	  grep -qx "module smie_ingress_rtl" $$dir/smie_ingress_rtl.sv || fail "no RTL copy of smie_ingress"; \
	  sed 's/^bind smie_ingress /bind smie_ingress_rtl /' rtl/chk/smie_ingress_bind.sv \
	    >$$dir/smie_ingress_rtl_bind.sv; \
	  rtl_copy=$$dir/smie_ingress_rtl.sv; rtl_arg="--rtl smie_ingress_rtl"; \
	fi; \
	python3 dv/gate/unit_wrapper.py --netlist $$netlist --module $$module \
	  $(addprefix --param ,$(call gate_unit_params,$*)) $$rtl_arg \
	  --out-netlist $$dir/netlist.v --out-wrapper $$dir/wrapper.sv >$$dir/wrapper.log 2>&1 || \
	  { cat $$dir/wrapper.log; fail "no wrapper"; }; \
	grep -vx "rtl/$$module.sv" $(RTL_F) >$$dir/rtl.f; \
	[ -z "$$rtl_copy" ] || echo $$rtl_copy >>$$dir/rtl.f; \
	grep -v $(foreach file,$(call gate_unit_nobind,$*),-e /$(file)) $(CHK_F) >$$dir/chk.f || true; \
	[ -z "$$rtl_copy" ] || echo $$dir/smie_ingress_rtl_bind.sv >>$$dir/chk.f; \
	echo "$(call gate_unit_nobind,$*)" >$$dir/binds_left_out.txt; \
	\
	/usr/bin/time -f "%e %M" -o $$dir/verilate_time.txt \
	  $(GATE_UNITS_VERILATOR) $(GATE_UNIT_DEFINES_$*) -f $$dir/rtl.f -f $$dir/chk.f \
	  $$dir/wrapper.sv $$dir/netlist.v $(GATE_MODELS_VERILATOR) -Idv/tb -f $(DV_TB_F) \
	  --top-module smie_tb_top $(PARAMS_default) --Mdir $$dir/obj -o ../smie_tb \
	  >$$dir/build.log 2>&1 || { tail -30 $$dir/build.log; fail "does not verilate"; }; \
	if grep "^%Warning-\(WIDTH\|PIN\)\w*: \S*\(rtl/smie_top.sv\|wrapper.sv\)" $$dir/build.log; then \
	  fail "the netlist ports differ from the RTL"; \
	fi; \
	/usr/bin/time -f "%e %M" -o $$dir/compile_time.txt \
	  $(MAKE) -s -C $$dir/obj -f Vsmie_tb_top.mk -j $(JOBS) $(GATE_UNITS_CXX) \
	  >$$dir/compile.log 2>&1 || { tail -30 $$dir/compile.log; fail "does not compile"; }; \
	\
	/usr/bin/time -f "%e %M" -o $$dir/run_time.txt timeout $(GATE_UNITS_TIMEOUT) \
	  $$dir/smie_tb +TEST=$$test +SEED=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	  >$$dir/test.log 2>&1; \
	read vs vk < <(tail -1 $$dir/verilate_time.txt); read cs ck < <(tail -1 $$dir/compile_time.txt); \
	read rs rk < <(tail -1 $$dir/run_time.txt); \
	echo "verilate $$vs s $$((vk / 1024)) MB, compile $$cs s $$((ck / 1024)) MB, run $$rs s $$((rk / 1024)) MB" \
	  >$$dir/times.txt; \
	if grep -qx "PASS $$test" $$dir/test.log; then \
	  echo "PASS gate_unit $$unit $$test seed $$seed" | tee $$dir/result.txt; \
	else \
	  grep -m 5 "ERROR\|FAIL\|Error" $$dir/test.log; \
	  fail "seed $$seed, see $$dir/test.log"; \
	fi
