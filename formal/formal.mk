FORMAL_BUILD := $(BUILD)/formal
# The lane schedule proof takes minutes, so it runs outside CI (make formal-sched).
FORMAL_SLOW := formal/ayb_solver_sched.sby
FORMAL_SBY := $(filter-out $(FORMAL_SLOW),$(sort $(wildcard formal/*.sby)))
FORMAL_TIMEOUT ?= 600
FORMAL_SLOW_TIMEOUT ?= 3600

# Each .sby runs in its own folder. A failed, undecided or timed-out proof
# fails the target.
define formal_run
	@test -n "$(1)" || { echo "FAIL formal: no .sby files"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@failed=0; \
	for sby in $(1); do \
		name=$$(basename $$sby .sby); \
		start=$$(date +%s); \
		if (cd formal && timeout $(2) sby -f -d $(abspath $(FORMAL_BUILD))/$$name $$name.sby) \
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
endef

.PHONY: formal formal-sched
formal:
	$(call formal_run,$(FORMAL_SBY),$(FORMAL_TIMEOUT))

# One task per lane, FORMAL_SCHED_JOBS at a time. sby fails if any task fails.
FORMAL_SCHED_JOBS ?= 2

formal-sched:
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); \
	if (cd formal && timeout $(FORMAL_SLOW_TIMEOUT) sby -f -j $(FORMAL_SCHED_JOBS) \
		--prefix $(abspath $(FORMAL_BUILD))/ayb_solver_sched ayb_solver_sched.sby) \
		> $(FORMAL_BUILD)/ayb_solver_sched.log 2>&1; then \
		result=PASS; \
	else \
		result=FAIL; \
	fi; \
	grep -E "\] DONE \(" $(FORMAL_BUILD)/ayb_solver_sched.log | sed 's/^.*ayb_solver_sched_/    /'; \
	echo "$$result ayb_solver_sched ($$(( $$(date +%s) - start )) s)"; \
	test $$result = PASS
