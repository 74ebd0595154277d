FORMAL_BUILD := $(BUILD)/formal
# The lane schedule proof takes minutes, so it runs outside CI (make formal-sched).
FORMAL_SLOW := formal/ayb_solver_sched.sby
FORMAL_SBY := $(filter-out $(FORMAL_SLOW),$(sort $(wildcard formal/*.sby)))
FORMAL_TIMEOUT ?= 600
FORMAL_SLOW_TIMEOUT ?= 3600

# Each .sby runs in its own folder, FORMAL_JOBS at a time. A prove with smtbmc
# runs its base case and induction side by side, so a job takes two cores. A
# failed, undecided or timed-out proof fails the target, and so does a group
# that leaves no result.
FORMAL_JOBS ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))
FORMAL_RESULTS := $(patsubst formal/%.sby,$(FORMAL_BUILD)/%.result,$(FORMAL_SBY))

$(FORMAL_BUILD)/%.result:
	@start=$$(date +%s); \
	if (cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(FORMAL_BUILD))/$* $*.sby) \
		> $(FORMAL_BUILD)/$*.log 2>&1; then \
		result=PASS; \
	else \
		result=FAIL; \
	fi; \
	{ echo "$$result $* ($$(( $$(date +%s) - start )) s): $$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' $(FORMAL_BUILD)/$*.log | tail -1)"; \
	if [ $$result = FAIL ]; then \
		grep -E "failed assertion|ERROR" $(FORMAL_BUILD)/$*.log | sed 's/^/    /' | head -5; \
	fi; } > $@

.PHONY: formal formal-sched
formal:
	@test -n "$(FORMAL_SBY)" || { echo "FAIL formal: no .sby files"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -j $(FORMAL_JOBS) $(FORMAL_RESULTS)
	@failed=0; \
	for result in $(FORMAL_RESULTS); do \
		cat $$result 2>/dev/null || echo "FAIL $$(basename $$result .result): no result"; \
		grep -q '^PASS ' $$result 2>/dev/null || failed=1; \
	done; \
	exit $$failed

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
