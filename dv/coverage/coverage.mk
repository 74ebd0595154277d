COVERAGE_BUILD := $(abspath $(BUILD))/coverage
COVERAGE_FLAGS := --coverage-line
COVERAGE_MIN := 90
COVERAGE_UNITS := cov fp solver
COVERAGE_HOOKS := dv/tb/tests.mk:TB_RUN_ARGS dv/unit/cov/cov.mk:COVERAGE_VFLAGS \
	dv/unit/fp/fp.mk:COVERAGE_VFLAGS dv/unit/solver/solver.mk:COVERAGE_VFLAGS

# Each unit target runs in its own folder of links to the work tree, because a
# unit simulation writes coverage.dat into its working folder.
COVERAGE_LINKS := $(filter-out build .git,$(notdir $(wildcard $(CURDIR)/* $(CURDIR)/.[!.]*)))

.PHONY: coverage coverage-hooks coverage-top coverage-units

coverage: coverage-units
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/dat/*.dat \
		> $(COVERAGE_BUILD)/merge.log 2>&1 || { cat $(COVERAGE_BUILD)/merge.log; exit 1; }
	$(PYTHON) dv/coverage/report.py --data $(COVERAGE_BUILD)/merged.dat \
		--exclusions dv/coverage/exclusions.txt --min $(COVERAGE_MIN) \
		--runs $(COVERAGE_BUILD)/runs.txt --cover-log $(COVERAGE_BUILD)/top.out \
		--uncovered $(COVERAGE_BUILD)/uncovered.txt

# A missing hook would leave every run writing the same coverage.dat.
coverage-hooks:
	@for hook in $(COVERAGE_HOOKS); do \
		grep -q "\$$($${hook##*:})" $${hook%%:*} \
			|| { echo "coverage: $${hook%%:*} does not pass $${hook##*:}"; exit 1; }; \
	done

# TOP LEVEL
coverage-top: coverage-hooks
	rm -rf $(COVERAGE_BUILD)/dat $(COVERAGE_BUILD)/runs.txt
	mkdir -p $(COVERAGE_BUILD)/dat
	@if $(MAKE) --no-print-directory test-top BUILD=$(COVERAGE_BUILD) \
			TB_VFLAGS='$(TB_VFLAGS) $(COVERAGE_FLAGS)' \
			TB_RUN_ARGS='+verilator+coverage+file+$(COVERAGE_BUILD)/dat/top_{name}_{seed}.dat' \
			> $(COVERAGE_BUILD)/top.out 2>&1; then \
		echo "test-top ok" >> $(COVERAGE_BUILD)/runs.txt; \
	else \
		echo "test-top failed, see top.out" >> $(COVERAGE_BUILD)/runs.txt; \
	fi; \
	for entry in $(TB_TESTS); do \
		test -s $(COVERAGE_BUILD)/dat/top_$${entry%%:*}_$${entry##*:}.dat \
			|| echo "test-top $${entry%%:*} $${entry##*:} no-data" >> $(COVERAGE_BUILD)/runs.txt; \
	done

# UNIT TESTBENCHES
coverage-units: coverage-top
	@for unit in $(COVERAGE_UNITS); do \
		work=$(COVERAGE_BUILD)/unit_$$unit; \
		rm -rf $$work; \
		mkdir -p $$work; \
		for link in $(COVERAGE_LINKS); do ln -s $(CURDIR)/$$link $$work/$$link; done; \
		if $(MAKE) --no-print-directory -C $$work test-$$unit BUILD=out \
			COVERAGE_VFLAGS='$(COVERAGE_FLAGS)' > $$work/run.out 2>&1; then \
			echo "test-$$unit ok" >> $(COVERAGE_BUILD)/runs.txt; \
		else \
			echo "test-$$unit failed, see unit_$$unit/run.out" >> $(COVERAGE_BUILD)/runs.txt; \
		fi; \
		if test -s $$work/coverage.dat; then \
			mv $$work/coverage.dat $(COVERAGE_BUILD)/dat/unit_$$unit.dat; \
		else \
			echo "test-$$unit no-data" >> $(COVERAGE_BUILD)/runs.txt; \
		fi; \
	done
