FORMAL_BUILD := $(BUILD)/formal
FORMAL_SBY := $(sort $(wildcard formal/*.sby))
FORMAL_TIMEOUT ?= 600

# Each .sby runs in its own folder. A failed, undecided or timed-out proof
# fails the target.
.PHONY: formal
formal:
	@test -n "$(FORMAL_SBY)" || { echo "FAIL formal: no .sby files"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@failed=0; \
	for sby in $(FORMAL_SBY); do \
		name=$$(basename $$sby .sby); \
		start=$$(date +%s); \
		if (cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(FORMAL_BUILD))/$$name $$name.sby) \
			> $(FORMAL_BUILD)/$$name.log 2>&1; then \
			result=PASS; \
		else \
			result=FAIL; failed=1; \
		fi; \
		echo "$$result $$name ($$(( $$(date +%s) - start )) s): $$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' $(FORMAL_BUILD)/$$name.log | tail -1)"; \
		if [ $$result = FAIL ]; then \
			grep -E "failed assertion|ERROR" $(FORMAL_BUILD)/$$name.log | sed 's/^/    /' | head -5; \
		fi; \
	done; \
	exit $$failed
