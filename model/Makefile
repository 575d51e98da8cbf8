BUILD    ?= ../build/model
RUMUR    ?= rumur
CC       := gcc
CFLAGS   := -O2 -mcx16
THREADS  ?= 2
TIMEOUT  ?= 300
MODELS   := uc_messages uc_pipeline

RUMUR_FLAGS := --threads $(THREADS) --pack-state off --deadlock-detection stuck --colour off

.PHONY: all FORCE
.SECONDARY:

all: $(addprefix run-,$(MODELS))

$(BUILD)/%.c: %.m
	mkdir -p $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A model that finds an error, times out or does not finish fails the target.
run-%: $(BUILD)/% FORCE
	@echo "checking $*"
	@timeout $(TIMEOUT) $< > $(BUILD)/$*.log 2>&1; \
	  rc=$$?; \
	  grep -E 'states, .* rules fired' $(BUILD)/$*.log; \
	  if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$*.log; then \
	    grep -E 'failed|Assertion|undefined' $(BUILD)/$*.log | head -n 3; \
	    echo "FAIL $* (exit $$rc, log $(BUILD)/$*.log)"; exit 1; \
	  fi; \
	  echo "PASS $*"
