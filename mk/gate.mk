GATE_BUILD = $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/syn/results/asap7/smie/smie_top/1_2_yosys.v
GATE_TEST ?= top_port0
GATE_SEED ?= 11
GATE_VFLAGS ?=

# Cell models are read where the flow keeps them, and the memory macros are our own. Verilator
# takes its flops from the flow's dff.v and dv/gate in place of the sequential library.
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LOGIC = $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
  OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v)
GATE_MODELS_ICARUS = dv/gate/smie_gate_macros.v $(GATE_LOGIC) \
  $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v
GATE_MODELS_VERILATOR = dv/gate/smie_gate_macros.v $(GATE_LOGIC) $(GATE_CELL_DIR)/dff.v \
  dv/gate/smie_gate_flops.v

# packages the testbench imports, since the netlist carries none
GATE_PKGS = rtl/smie_pkg.sv rtl/smie_regs_pkg.sv

define gate_inputs
	@if [ -z "$$FLOW_HOME" ] || [ ! -d "$(GATE_CELL_DIR)" ]; then \
	  echo "gate: FLOW_HOME must name the flow directory of OpenROAD-flow-scripts"; exit 1; \
	fi
	@if [ ! -f "$(GATE_NETLIST)" ]; then \
	  echo "gate: no netlist at $(GATE_NETLIST), run make synth or set GATE_NETLIST"; exit 1; \
	fi
endef

# A netlist is used only when the RTL stamp beside it matches the tree (syn/rtl_stamp.py check for
# the flow variables $(1) and the stamp $(2)). The reason for a refusal is left in stamp_reason.
gate_stamp = stamp_reason=$$(set -o pipefail; { $(call syn_stamp,$(1),check --stamp $(2)); } 2>&1 | tail -1)

define gate_stamp_top
	@$(call gate_stamp,SMIE_UNIT=smie_top,$(dir $(GATE_NETLIST))smie_rtl_stamp.txt) || \
	  { echo "FAIL gate_test smie_top: $${stamp_reason#rtl_stamp: }"; exit 1; }
endef

.PHONY: gate gate-reset gate-reset-top gate-test

# every check runs to its end, and any fails the target
gate:
	@status=0; \
	$(MAKE) -s gate-reset || status=1; \
	$(MAKE) -s gate-units || status=1; \
	$(MAKE) -s gate-test || status=1; \
	exit $$status

# Every unit of smie_top and the top-level glue, each from its own netlist, from X through reset
# in Icarus (dv/gate/reset_tb.py writes each testbench). A unit uses its routed netlist when make
# pnr has written one and its synthesized netlist otherwise, and port 0 of the ingress takes the
# netlist of the smie_ingress layout run. A netlist is refused when its stamp is missing or differs
# from the tree, and a routed netlist also when it is older than the synthesized one beside it,
# whose stamp it would otherwise borrow. The glue runs with every unit replaced by a stub that
# drives its outputs as the unit check leaves them. A missing netlist fails the target.
GATE_RESET = $(GATE_BUILD)/reset
GATE_RESET_UNITS = smie_maint smie_init smie_scrub smie_search smie_optable smie_arb smie_keystore \
  smie_tweak smie_mac smie_dnport smie_wpath smie_rverify smie_faultq smie_regs \
  smie_ingress_port0 smie_ingress_port1 smie_ingress_port2 smie_ingress_port3 smie_top_glue
GATE_RESULTS = $(BUILD)/syn/results/asap7/smie
GATE_MODELS_ROUTED = dv/gate/smie_gate_macros.v $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) \
  $(GATE_CELL_DIR)/empty.v
gate_module = $(if $(filter smie_ingress_port%,$(1)),smie_ingress,$(if $(filter smie_top_glue,$(1)),smie_top,$(1)))
gate_candidates = $(if $(filter smie_ingress_port0,$(1)),smie_ingress/6_final.v smie_ingress/1_2_yosys.v) \
  $(if $(filter smie_top_glue,$(1)),,$(1)/6_final.v) $(1)/1_2_yosys.v
gate-reset:
	@if [ -z "$$FLOW_HOME" ] || [ ! -d "$(GATE_CELL_DIR)" ]; then \
	  echo "gate: FLOW_HOME must name the flow directory of OpenROAD-flow-scripts"; exit 1; \
	fi
	@status=0; \
	for unit in $(GATE_RESET_UNITS); do \
	  $(MAKE) -s --no-print-directory gate-reset-unit-$$unit || status=1; \
	done; \
	echo "gate-reset summary"; \
	for unit in $(GATE_RESET_UNITS); do \
	  grep -h "^PASS gate_reset\|^FAIL gate_reset" $(GATE_RESET)/$$unit/result.txt 2>/dev/null || \
	    echo "FAIL gate_reset $$unit: no result"; \
	done; \
	exit $$status

gate-reset-unit-%:
	@rm -rf $(GATE_RESET)/$*; mkdir -p $(GATE_RESET)/$*
	@netlist=""; for candidate in $(call gate_candidates,$*); do \
	  if [ -z "$$netlist" ] && [ -f $(GATE_RESULTS)/$$candidate ]; then netlist=$(GATE_RESULTS)/$$candidate; fi; \
	done; \
	if [ -z "$$netlist" ]; then \
	  echo "FAIL gate_reset $*: no netlist ($(strip $(call gate_candidates,$*)) under $(GATE_RESULTS))" \
	    | tee $(GATE_RESET)/$*/result.txt; exit 1; \
	fi; \
	echo "$$netlist" >$(GATE_RESET)/$*/netlist.txt; \
	ln -s "$$(readlink -f $$netlist)" $(GATE_RESET)/$*/netlist.v; \
	folder=$$(dirname $$netlist); \
	if [ $$(basename $$netlist) = 6_final.v ] && [ $$netlist -ot $$folder/1_2_yosys.v ]; then \
	  echo "FAIL gate_reset $*: $$netlist is older than $$folder/1_2_yosys.v and its stamp" \
	    | tee $(GATE_RESET)/$*/result.txt; exit 1; \
	fi; \
	$(call gate_stamp,$(call syn_variant_vars,$*),$$folder/smie_rtl_stamp.txt) || \
	  { echo "FAIL gate_reset $*: $${stamp_reason#rtl_stamp: }" | tee $(GATE_RESET)/$*/result.txt; exit 1; }
	@stubs=""; \
	if [ $* = smie_top_glue ]; then \
	  rtlil=$(GATE_RESULTS)/smie_top_glue/1_1_yosys_canonicalize.rtlil; \
	  [ -f $$rtlil ] || { echo "FAIL gate_reset $*: no $$rtlil" | tee $(GATE_RESET)/$*/result.txt; exit 1; }; \
	  stubs="--stubs $$rtlil --stub-out $(GATE_RESET)/$*/stubs.v"; \
	fi; \
	python3 dv/gate/reset_tb.py --netlist $(GATE_RESET)/$*/netlist.v --module $(call gate_module,$*) \
	  $$stubs --out $(GATE_RESET)/$*/tb.v --list >$(GATE_RESET)/$*/ports.txt || \
	  { echo "FAIL gate_reset $*: no testbench" | tee $(GATE_RESET)/$*/result.txt; exit 1; }
	@/usr/bin/time -f "compile %e s, %M KB peak" -o $(GATE_RESET)/$*/compile_time.txt \
	  iverilog -g2012 -s smie_gate_reset_tb -o $(GATE_RESET)/$*/tb.vvp $(GATE_RESET)/$*/tb.v \
	  $$([ -f $(GATE_RESET)/$*/stubs.v ] && echo $(GATE_RESET)/$*/stubs.v) $(GATE_MODELS_ROUTED) $(GATE_RESET)/$*/netlist.v \
	  >$(GATE_RESET)/$*/compile.log 2>&1 || \
	  { tail -20 $(GATE_RESET)/$*/compile.log; \
	    echo "FAIL gate_reset $*: the netlist does not compile" | tee $(GATE_RESET)/$*/result.txt; exit 1; }
	@if grep -q "expects .* bits\|[Uu]nknown module" $(GATE_RESET)/$*/compile.log; then \
	  grep "expects .* bits\|[Uu]nknown module" $(GATE_RESET)/$*/compile.log | head; \
	  echo "FAIL gate_reset $*: ports or cells differ from the netlist" | tee $(GATE_RESET)/$*/result.txt; \
	  exit 1; \
	fi
	@/usr/bin/time -f "run %e s, %M KB peak" -o $(GATE_RESET)/$*/run_time.txt \
	  vvp -n $(GATE_RESET)/$*/tb.vvp >$(GATE_RESET)/$*/reset.log 2>&1; \
	grep "^unknown" $(GATE_RESET)/$*/reset.log | head -20; \
	if grep -q "^PASS gate_reset" $(GATE_RESET)/$*/reset.log; then \
	  echo "$$(grep -h '^PASS gate_reset' $(GATE_RESET)/$*/reset.log), netlist $$(cat $(GATE_RESET)/$*/netlist.txt)" \
	    | tee $(GATE_RESET)/$*/result.txt; \
	else \
	  { grep -h '^FAIL gate_reset' $(GATE_RESET)/$*/reset.log || echo "FAIL gate_reset $*: no result, see reset.log"; } \
	    | tee $(GATE_RESET)/$*/result.txt; exit 1; \
	fi

# The whole stitched netlist in one Icarus run, with the hand-written harness of smie_top. Icarus
# has not finished reading the netlist of the full design, so gate-reset checks unit by unit.
gate-reset-top:
	$(gate_inputs)
	@mkdir -p $(GATE_BUILD)
	@/usr/bin/time -f "gate-reset compile: %e s, %M KB peak" \
	  -o $(GATE_BUILD)/reset_compile_time.txt \
	  iverilog -g2012 -s smie_gate_reset_tb -o $(GATE_BUILD)/smie_gate_reset.vvp \
	  dv/gate/smie_gate_reset_tb.v $(GATE_MODELS_ICARUS) $(GATE_NETLIST) \
	  >$(GATE_BUILD)/reset_compile.log 2>&1 || \
	  { cat $(GATE_BUILD)/reset_compile.log; echo "FAIL gate_reset: the netlist does not compile"; \
	    exit 1; }
	@cat $(GATE_BUILD)/reset_compile_time.txt
	@if grep -q "expects .* bits" $(GATE_BUILD)/reset_compile.log; then \
	  grep "expects .* bits" $(GATE_BUILD)/reset_compile.log; \
	  echo "FAIL gate_reset: port widths differ from the netlist"; exit 1; \
	fi
	@vvp -n $(GATE_BUILD)/smie_gate_reset.vvp | tee $(GATE_BUILD)/reset.log
	@grep -q "^PASS gate_reset" $(GATE_BUILD)/reset.log

# One top-level test on the netlist, without the bound checkers that reach into the RTL. Verilator
# needs several times the memory of the largest unit to read the whole netlist at once, so the
# netlist is split into its units, and each unit is verilated alone into a library that the
# testbench links. A library newer than the netlist and the models is kept. The dataflow optimizer
# is off, because it adds about half to the time of a unit and gains little on mapped logic. The
# C++ is compiled without optimization, because the test is short and the compile takes most of
# the time, and outside the compiler cache, which it would otherwise fill.
GATE_SPLIT = $(GATE_BUILD)/netlist
GATE_OBJ = $(GATE_BUILD)/obj
GATE_CXX_OPT = OPT_FAST=-O0 OPT_SLOW=-O0 OBJCACHE=
GATE_VERILATOR = verilator -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
  --timescale 1ns/1ps -fno-dfg $(GATE_VFLAGS)

$(GATE_BUILD)/smie_tb: $(wildcard $(GATE_NETLIST)) dv/gate/smie_gate_macros.v \
  dv/gate/smie_gate_flops.v $(GATE_PKGS) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.f)
	$(gate_inputs)
	$(gate_stamp_top)
	@rm -rf $(GATE_SPLIT) $(GATE_OBJ)/top
	@mkdir -p $(GATE_SPLIT) $(GATE_OBJ)/top
	@awk -v dir=$(GATE_SPLIT) \
	  '/^module / { name = $$2; sub(/\(.*/, "", name); file = dir "/" name ".v" } \
	  file { print > file } /^endmodule/ { close(file); file = "" }' $(GATE_NETLIST)
	@/usr/bin/time -f "gate-test compile: %e s, %M KB peak" -o $(GATE_BUILD)/test_compile_time.txt \
	  sh -c 'set -e; libs=""; \
	  for file in $(GATE_SPLIT)/*.v; do \
	    unit=$$(basename $$file .v); [ $$unit = smie_top ] && continue; \
	    lib=$(abspath $(GATE_OBJ))/$$unit/lib$$unit.a; \
	    libs="$$libs $(GATE_OBJ)/$$unit/$$unit.sv $$lib"; \
	    fresh=1; \
	    for dep in $(GATE_NETLIST) $(GATE_MODELS_VERILATOR); do [ $$lib -nt $$dep ] || fresh=0; done; \
	    if [ $$fresh = 1 ]; then echo "unit $$unit is up to date"; continue; fi; \
	    echo "unit $$unit"; \
	    rm -rf $(GATE_OBJ)/$$unit; \
	    mkdir -p $(GATE_OBJ)/$$unit; \
	    $(GATE_VERILATOR) --cc --lib-create $$unit --top-module $$unit $(GATE_MODELS_VERILATOR) \
	      $$file --Mdir $(GATE_OBJ)/$$unit; \
	    $(MAKE) -C $(GATE_OBJ)/$$unit -f V$$unit.mk -j $(JOBS) $(GATE_CXX_OPT); \
	  done; \
	  echo "testbench"; \
	  $(GATE_VERILATOR) --cc --exe --main --timing --assert -DSMIE_GATE $(GATE_PKGS) \
	    $(GATE_MODELS_VERILATOR) $(GATE_SPLIT)/smie_top.v $$libs -Idv/tb -f $(DV_TB_F) \
	    --top-module smie_tb_top \
	    --Mdir $(GATE_OBJ)/top -o ../../smie_tb; \
	  $(MAKE) -C $(GATE_OBJ)/top -f Vsmie_tb_top.mk -j $(JOBS) $(GATE_CXX_OPT)' \
	  >$(GATE_BUILD)/test_compile.log 2>&1 || \
	  { tail -40 $(GATE_BUILD)/test_compile.log; echo "FAIL gate_test: the netlist does not compile"; \
	    exit 1; }
	@cat $(GATE_BUILD)/test_compile_time.txt

gate-test: $(GATE_BUILD)/smie_tb
	$(gate_inputs)
	$(gate_stamp_top)
	@/usr/bin/time -f "gate-test run: %e s, %M KB peak" -o $(GATE_BUILD)/test_run_time.txt \
	  $(GATE_BUILD)/smie_tb +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) +verilator+seed+$(GATE_SEED) \
	  +verilator+rand+reset+2 >$(GATE_BUILD)/test.log 2>&1; \
	  cat $(GATE_BUILD)/test_run_time.txt; \
	  if grep -q "^PASS $(GATE_TEST)" $(GATE_BUILD)/test.log; then \
	    echo "PASS gate_test $(GATE_TEST)"; \
	  else \
	    tail -20 $(GATE_BUILD)/test.log; \
	    echo "FAIL gate_test $(GATE_TEST) (log $(GATE_BUILD)/test.log)"; exit 1; \
	  fi
