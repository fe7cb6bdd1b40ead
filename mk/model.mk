# murphi models of the same-line ordering protocol, run outside CI
MODEL_BUILD ?= $(BUILD)/model
MODEL_THREADS ?= 2

.PHONY: model
model:
	@MODEL_THREADS=$(MODEL_THREADS) model/run_models.sh $(MODEL_BUILD)
