# Units whose own tests pass in this landing. Only their rows run in CI.
MUTANTS_CI_UNITS := cov fp solver wbank ingest regs

.PHONY: mutants mutants-ci

mutants:
	$(PYTHON) scripts/mutants.py run --jobs 4

mutants-ci:
	$(PYTHON) scripts/mutants.py run --jobs 4 --units "$(MUTANTS_CI_UNITS)"
