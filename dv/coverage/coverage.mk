COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_MIN := 90

# RUNS
# Each test target leaves a record in its build folder: "<target> ok" when it
# passed, "<target> failed" when the top-level runs failed, nothing when a unit
# target stopped. Its data files are removed when it starts.
COVERAGE_RUNS := test-top:$(TB_BUILD):$(TB_BIN) \
	test-cov:$(COV_BUILD):$(COV_BUILD)/obj/ayb_cov_tb \
	test-fp:$(FP_BUILD):$(FP_BUILD)/obj/tb_fp \
	test-solver:$(SOLVER_BUILD):$(SOLVER_BUILD)/obj_dir/tb_solver
COVERAGE_TOP_RECORD = tests $(strip $(TB_TESTS))

# A record is reused only when no source file is newer, so a run from an older
# design or testbench is never counted.
COVERAGE_SOURCES := rtl dv sw Makefile
COVERAGE_NEWER = find $(COVERAGE_SOURCES) -type f -not -path '*/__pycache__/*' \
	-not -path 'dv/coverage/*' -not -path 'dv/mutants/*' -newer $(1) -print -quit

.PHONY: coverage coverage-runs

coverage: coverage-runs
	rm -rf $(COVERAGE_BUILD)
	mkdir -p $(COVERAGE_BUILD)
	@for run in $(COVERAGE_RUNS); do \
		IFS=: read -r target folder binary <<< "$$run"; \
		head -1 $$folder/record.txt >> $(COVERAGE_BUILD)/runs.txt 2>/dev/null \
			|| echo "$$target did not finish" >> $(COVERAGE_BUILD)/runs.txt; \
		if [ $$target = test-top ]; then \
			data="$(foreach entry,$(TB_TESTS),$(TB_BUILD)/coverage/$(subst :,_,$(entry)).dat)"; \
		else \
			data=$$folder/coverage.dat; \
		fi; \
		for file in $$data; do \
			if [ ! -s $$file ]; then \
				echo "$$target $$file missing" >> $(COVERAGE_BUILD)/runs.txt; \
			elif [ ! $$file -nt $$binary ]; then \
				echo "$$target $$file older than its simulator" >> $(COVERAGE_BUILD)/runs.txt; \
			else \
				echo $$file >> $(COVERAGE_BUILD)/data.txt; \
			fi; \
		done; \
	done
	test -s $(COVERAGE_BUILD)/data.txt || { cat $(COVERAGE_BUILD)/runs.txt; exit 1; }
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $$(cat $(COVERAGE_BUILD)/data.txt) \
		> $(COVERAGE_BUILD)/merge.log 2>&1 || { cat $(COVERAGE_BUILD)/merge.log; exit 1; }
	$(PYTHON) dv/coverage/report.py --data $(COVERAGE_BUILD)/merged.dat \
		--exclusions dv/coverage/exclusions.txt --min $(COVERAGE_MIN) \
		--runs $(COVERAGE_BUILD)/runs.txt --cover-log $(TB_BUILD)/test-top.out \
		--uncovered $(COVERAGE_BUILD)/uncovered.txt

# Runs a test target again when its record is missing, older than a source or,
# for the top level, from another test list. A failing target still counts: its
# record says so and the report fails.
coverage-runs:
	@for run in $(COVERAGE_RUNS); do \
		IFS=: read -r target folder binary <<< "$$run"; \
		record=$$folder/record.txt; \
		if [ ! -f $$record ] || [ -n "$$($(call COVERAGE_NEWER,$$record))" ] \
			|| { [ $$target = test-top ] && [ "$$(sed -n 2p $$record)" != "$(COVERAGE_TOP_RECORD)" ]; }; then \
			echo "coverage: running $$target"; \
			$(MAKE) --no-print-directory $$target || true; \
		else \
			echo "coverage: reusing $$target from $$record"; \
		fi; \
	done
