# murphi models of the same-line ordering protocol, run outside CI
MODEL_BUILD ?= $(BUILD)/model

.PHONY: model
model:
	@model/run_models.sh $(MODEL_BUILD)
