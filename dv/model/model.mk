# Protocol models, run outside CI by make model

MODEL_BUILD := $(BUILD)/model
MODELS := atc_xlat atc_inval atc_pipe

.PHONY: model model-failures

model:
	@bash dv/model/run_model.sh $(MODEL_BUILD) $(MODELS)

# One-line changes on copies in build/model/fail, each expected to fail
model-failures:
	@python3 dv/model/run_failures.py $(MODEL_BUILD)/fail
