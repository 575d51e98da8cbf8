# FORMAL
# Every .sby file in dv/formal is one proof. A run that does not pass, including a
# time-out or an undecided result, fails the target.
FORMAL_DIR   := $(BUILD)/formal
FORMAL_JOBS  ?= 3
# The longest proof starts first
FORMAL_ALL   := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_RUNS  := $(filter uop_cache,$(FORMAL_ALL)) $(filter-out uop_cache,$(FORMAL_ALL))
FORMAL_SRC   := $(wildcard dv/formal/*.sv) $(shell cat $(RTL_F))

.PHONY: formal

formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) \
	  $(foreach r,$(FORMAL_RUNS),$(FORMAL_DIR)/$(r).status) || true
	@fail=0; \
	for r in $(FORMAL_RUNS); do \
	  s=$$(cat $(FORMAL_DIR)/$$r.status 2>/dev/null || echo "no result"); \
	  echo "FORMAL $$r: $$s"; \
	  [ "$$s" = pass ] || fail=1; \
	done; \
	[ $$fail -eq 0 ]

$(FORMAL_DIR)/%.status: dv/formal/%.sby $(FORMAL_SRC)
	@mkdir -p $(@D)
	@cd dv/formal && sby -f --prefix $(abspath $(FORMAL_DIR))/$* $*.sby \
	  > $(abspath $(FORMAL_DIR))/$*.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ]; then echo pass; \
	  else echo "fail ($$(grep -ho 'DONE ([A-Z]*' $(abspath $(FORMAL_DIR))/$*.log | tr '\n' ' '))"; fi \
	  > $(abspath $@)
