BUILD ?= build
CRYPTO_BUILD = $(BUILD)/crypto
CRYPTO_BIN = $(CRYPTO_BUILD)/obj/Vsmie_crypto_tb

CRYPTO_RTL := \
  rtl/smie_pkg.sv \
  rtl/smie_ram_1r1w.sv \
  rtl/smie_sbox.sv \
  rtl/smie_aes_round.sv \
  rtl/smie_aes_key_step.sv \
  rtl/smie_tweak.sv \
  rtl/smie_mac.sv \
  rtl/chk/smie_tweak_chk.sv \
  rtl/chk/smie_mac_chk.sv \
  rtl/chk/smie_tweak_bind.sv \
  rtl/chk/smie_mac_bind.sv

CRYPTO_TB := \
  dv/unit/crypto/smie_crypto_aes_pipe.sv \
  dv/unit/crypto/smie_crypto_tb.sv \
  dv/unit/crypto/smie_crypto_exit.cpp

CRYPTO_VECTORS := \
  dv/tests/cases/aes_vectors.txt \
  dv/tests/cases/tag_vectors.txt \
  dv/tests/fixtures/fips197_vectors.txt

.PHONY: test-crypto crypto-vectors

# aes round pipeline, tweak and mac with their checkers, one build
$(CRYPTO_BIN): $(CRYPTO_RTL) $(CRYPTO_TB) mk/crypto.mk $(COV_VLT)
	@mkdir -p $(CRYPTO_BUILD)
	@$(call cpu_time,test-crypto) $(VERILATE) --assert $(VERILATOR_SHORT_CXX) \
	  --x-initial unique --x-assign unique $(COV_FLAGS) \
	  --top-module smie_crypto_tb -Mdir $(CRYPTO_BUILD)/obj \
	  $(CRYPTO_RTL) $(CRYPTO_TB)
	@+$(call cpu_time,test-crypto) $(call model_cxx,$(CRYPTO_BUILD)/obj,smie_crypto_tb,$(MODEL_CXX_SHORT))

test-crypto: $(CRYPTO_BIN) $(CRYPTO_VECTORS)
	@mkdir -p $(COV_DATA)
	$(CRYPTO_BIN) +verilator+rand+reset+2 +verilator+seed+1 +verilator+quiet $(call cov_file,crypto)

# regenerates the committed vector files
crypto-vectors:
	python3 scripts/gen_vectors.py

# the testbench runs its vectors in one sequence, so it is one test (ONE_TEST=smie_crypto_tb)
.PHONY: test-crypto-build test-crypto-one test-crypto-list
test-crypto-build: $(CRYPTO_BIN)

test-crypto-one: $(CRYPTO_BIN) $(CRYPTO_VECTORS)
	@test "$(ONE_TEST)" = smie_crypto_tb || { echo "FAIL $(ONE_TEST): no such test"; exit 1; }
	@$(CRYPTO_BIN) +verilator+rand+reset+2 +verilator+seed+$(ONE_SEED) +verilator+quiet +stop_at_failure \
	  +verilator+coverage+file+/dev/null

test-crypto-list:
	@echo "smie_crypto_tb 1"
