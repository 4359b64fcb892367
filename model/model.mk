# =============================================================================
# model.mk : rumur model checking of the protocol models
# =============================================================================

RUMUR      ?= rumur
MODELS     := tnl_msg tnl_pipe
MODEL_DIR  := $(BUILD)/model

model: $(foreach m,$(MODELS),$(MODEL_DIR)/$(m).ok)

$(MODEL_DIR)/%.ok: model/%.m
	@mkdir -p $(MODEL_DIR)
	$(RUMUR) --output $(MODEL_DIR)/$*.c $<
	cc -O2 -mcx16 -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	$(MODEL_DIR)/$* | tee $(MODEL_DIR)/$*.log
	@grep -q "No error found" $(MODEL_DIR)/$*.log
	@touch $@
