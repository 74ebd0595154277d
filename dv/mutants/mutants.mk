# Units whose own tests pass in this landing. Only their rows run in CI.
MUTANTS_CI_UNITS := cov fp solver wbank ingest regs

# Rows run side by side, as many as the cores allow with two compile jobs each.
MUTANTS_RUN := $(PYTHON) scripts/mutants.py run --build $(BUILD) --build-jobs 2

.PHONY: mutants mutants-ci

mutants:
	$(MUTANTS_RUN)

mutants-ci:
	$(MUTANTS_RUN) --units "$(MUTANTS_CI_UNITS)"

# Checker faults, outside CI: each row must make its named assertion fire. One
# row at a time, so the builds stay at two compile jobs.
.PHONY: mutants-checkers
mutants-checkers:
	$(MUTANTS_RUN) --jobs 1 --table dv/mutants/checker_faults.tsv
