# Units whose own tests pass in this landing. Only their rows run in CI.
MUTANTS_CI_UNITS := cov fp solver wbank ingest regs combiner presteer

# Rows run side by side, one a core, with two compile jobs each.
MUTANTS_RUN := $(PYTHON) scripts/mutants.py run --build $(BUILD) --build-jobs 2

.PHONY: mutants mutants-ci

# Faults reported from outside the draw run from a table of their own, in CI
# as well. Both tables run even when the first fails, and the target fails if
# either does.
REPORTED_FAULTS := dv/mutants/reported_faults.tsv

mutants:
	status=0; $(MUTANTS_RUN) || status=1; \
	$(MUTANTS_RUN) --table $(REPORTED_FAULTS) || status=1; exit $$status

mutants-ci:
	status=0; $(MUTANTS_RUN) --units "$(MUTANTS_CI_UNITS)" || status=1; \
	$(MUTANTS_RUN) --table $(REPORTED_FAULTS) || status=1; exit $$status

# Checker faults, outside CI: each row must make its named assertion fire. One
# row at a time, so the builds stay at two compile jobs. A row's simulation runs
# on past its assertion failures, up to the limit, and the row passes when its
# named assertion is among those that failed in the first failing cycle. A fault
# often breaks several assertions in one cycle, and the simulator reports only
# the first of them when it stops there.
CHECKER_ERROR_LIMIT := 500

.PHONY: mutants-checkers
mutants-checkers:
	$(MUTANTS_RUN) --jobs 1 --error-limit $(CHECKER_ERROR_LIMIT) --table dv/mutants/checker_faults.tsv
