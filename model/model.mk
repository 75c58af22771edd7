MODEL_DIR ?= model
MODEL_BUILD ?= build/model
MODEL_TIMEOUT ?= 300
MODELS := link txpipe goorder

.PHONY: model
model: $(MODELS:%=model-%)

.SECONDARY: $(MODELS:%=$(MODEL_BUILD)/%.c) $(MODELS:%=$(MODEL_BUILD)/%.bin)

$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@mkdir -p $(@D)
	rumur --pack-state off --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	cc -O2 -mcx16 -pthread -o $@ $<

# A verifier exits non-zero on a failed property or an unreached cover.
model-%: $(MODEL_BUILD)/%.bin
	@timeout $(MODEL_TIMEOUT) $< > $(MODEL_BUILD)/$*.log 2>&1 || \
	  { tail -n 60 $(MODEL_BUILD)/$*.log; echo "model $* FAILED"; exit 1; }
	@grep -E "states, .* rules fired" $(MODEL_BUILD)/$*.log | sed 's/^\s*/model $*: /'
