INGRESS_UNIT_DIR := dv/unit/ingress
INGRESS_UNIT_OBJ = $(BUILD)/unit_ingress
INGRESS_UNIT_SRC := rtl/smie_pkg.sv rtl/smie_fifo.sv rtl/smie_ram_1r1w.sv \
  rtl/smie_ingress_lowest.sv rtl/smie_ingress_order.sv rtl/smie_ingress_rr.sv rtl/smie_ingress_rd.sv rtl/smie_ingress_wr.sv \
  rtl/smie_ingress.sv rtl/smie_dnport.sv \
  rtl/chk/smie_ingress_chk.sv rtl/chk/smie_ingress_bind.sv \
  rtl/chk/smie_dnport_chk.sv rtl/chk/smie_dnport_bind.sv \
  $(INGRESS_UNIT_DIR)/smie_dnport_utb.sv $(INGRESS_UNIT_DIR)/smie_ingress_tb.sv

.PHONY: test-ingress

# ingress and downstream port with their checkers, one build, every test in one run
$(INGRESS_UNIT_OBJ)/Vsmie_ingress_tb: $(INGRESS_UNIT_SRC) $(INGRESS_UNIT_DIR)/smie_ingress_tb_common.svh \
  $(INGRESS_UNIT_DIR)/smie_ingress_tb_finish.cpp $(COV_VLT)
	@mkdir -p $(INGRESS_UNIT_OBJ)
	@$(call cpu_time,test-ingress) $(VERILATE) --assert $(VERILATOR_SHORT_CXX) \
	  --x-initial unique --x-assign unique --timescale 1ns/100ps $(COV_FLAGS) -I$(INGRESS_UNIT_DIR) \
	  --top-module smie_ingress_tb --Mdir $(INGRESS_UNIT_OBJ) \
	  -CFLAGS -DVL_USER_FINISH $(INGRESS_UNIT_SRC) $(INGRESS_UNIT_DIR)/smie_ingress_tb_finish.cpp
	@+$(call cpu_time,test-ingress) $(call model_cxx,$(INGRESS_UNIT_OBJ),smie_ingress_tb,$(MODEL_CXX_SHORT))

test-ingress: $(INGRESS_UNIT_OBJ)/Vsmie_ingress_tb
	@mkdir -p $(COV_DATA)
	$(INGRESS_UNIT_OBJ)/Vsmie_ingress_tb +verilator+rand+reset+2 +verilator+seed+1 +verilator+quiet \
	  $(call cov_file,ingress)

# one test, ending at its first failing check (ONE_TEST, ONE_SEED)
.PHONY: test-ingress-build test-ingress-one test-ingress-list
test-ingress-build: $(INGRESS_UNIT_OBJ)/Vsmie_ingress_tb

test-ingress-one: $(INGRESS_UNIT_OBJ)/Vsmie_ingress_tb
	@$(INGRESS_UNIT_OBJ)/Vsmie_ingress_tb +verilator+rand+reset+2 +verilator+seed+$(ONE_SEED) \
	  +verilator+quiet +test=$(ONE_TEST) +stop_at_failure +verilator+coverage+file+/dev/null

test-ingress-list:
	@sed -n '/string test_names\[NUM_TESTS\]/,/};/p' $(INGRESS_UNIT_DIR)/smie_ingress_tb.sv | \
	  grep -o '"[a-z0-9_]*"' | tr -d '"' | sed 's/$$/ 1/'
