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
$(INGRESS_UNIT_OBJ)/Vsmie_ingress_tb: $(INGRESS_UNIT_SRC) \
  $(INGRESS_UNIT_DIR)/smie_ingress_tb_finish.cpp
	@mkdir -p $(INGRESS_UNIT_OBJ)
	verilator --binary --timing --assert -j $(JOBS) $(VERILATOR_SHORT_CXX) \
	  --x-initial unique --x-assign unique --timescale 1ns/100ps \
	  --top-module smie_ingress_tb --Mdir $(INGRESS_UNIT_OBJ) \
	  -CFLAGS -DVL_USER_FINISH $(INGRESS_UNIT_SRC) $(INGRESS_UNIT_DIR)/smie_ingress_tb_finish.cpp

test-ingress: $(INGRESS_UNIT_OBJ)/Vsmie_ingress_tb
	$(INGRESS_UNIT_OBJ)/Vsmie_ingress_tb +verilator+rand+reset+2 +verilator+seed+1 +verilator+quiet
