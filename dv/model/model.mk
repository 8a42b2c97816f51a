# Protocol models, run outside CI by make model

MODEL_BUILD := $(BUILD)/model
MODELS := atc_msg atc_pipe

.PHONY: model

model:
	@bash dv/model/run_model.sh $(MODEL_BUILD) $(MODELS)
