MODEL_OUT := build/model
RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -mcx16
MODEL_THREADS ?= 2
MODELS := replay_msg replay_cycle

.PHONY: model $(MODELS:%=model-%)

model: $(MODELS:%=model-%)

# the verifier exits non-zero on any error; the summary line goes to the console
$(MODELS:%=model-%): model-%: $(MODEL_OUT)/%
	@echo "model $*"
	@$< > $(MODEL_OUT)/$*.out 2>&1 || { tail -n 60 $(MODEL_OUT)/$*.out; false; }
	@grep -q 'No error found' $(MODEL_OUT)/$*.out
	@grep -A2 'State Space Explored' $(MODEL_OUT)/$*.out | tail -n 1

$(MODELS:%=$(MODEL_OUT)/%): $(MODEL_OUT)/%: dv/model/%.m
	@mkdir -p $(@D)
	$(RUMUR) --quiet --deadlock-detection off --threads $(MODEL_THREADS) --output $@.c $<
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $@.c -lpthread
