# Ordering, link and transpose flow models

BUILD   ?= ../build/model
RUMUR   ?= rumur
CC      ?= cc
THREADS ?= 2
LIMIT   ?= 300
PYTHON  ?= python3
MODELS  := ordering req_pipeline link
SHELL   := /bin/bash
.SHELLFLAGS := -o pipefail -c

.PHONY: model flow clean FORCE
.SECONDARY:

model: $(addprefix $(BUILD)/,$(addsuffix .pass,$(MODELS))) flow

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) --threads $(THREADS) $< -o $@

$(BUILD)/%: $(BUILD)/%.c
	$(CC) -O2 -mcx16 -o $@ $< -lpthread

# Keep the log of a failing run, and count a run past the limit as a failure
$(BUILD)/%.pass: $(BUILD)/% FORCE
	@echo "model $*: checking, limit $(LIMIT) s"
	@rm -f $@
	@timeout $(LIMIT) $< > $(BUILD)/$*.log 2>&1; status=$$?; \
	  grep -E "error\(s\)|states, |cover " $(BUILD)/$*.log | grep -v "explored in"; \
	  if [ $$status -eq 124 ]; then echo "model $*: FAILED, over $(LIMIT) s"; exit 1; fi; \
	  if [ $$status -ne 0 ]; then echo "model $*: FAILED, see $(BUILD)/$*.log"; exit 1; fi
	@echo "model $*: passed"
	@touch $@

# Print the model's progress and keep its tables in the build folder
flow: | $(BUILD)
	@echo "model transpose_flow: running"
	@$(PYTHON) transpose_flow.py | tee $(BUILD)/transpose_flow.log

$(BUILD):
	mkdir -p $@

FORCE:

clean:
	rm -rf $(BUILD)
