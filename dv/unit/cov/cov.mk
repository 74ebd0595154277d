COV_BUILD := $(BUILD)/cov
COV_SEED ?= 7

.PHONY: test-cov
test-cov:
	rm -f $(COV_BUILD)/record.txt $(COV_BUILD)/coverage.dat
	mkdir -p $(COV_BUILD)
	verilator --binary --timing --assert -j $(shell nproc) $(COVERAGE_VFLAGS) $(CACHE_VFLAGS) \
	  --x-assign unique --x-initial unique \
	  --top-module ayb_cov_tb -Mdir $(COV_BUILD)/obj -o ayb_cov_tb \
	  +incdir+rtl/include -F rtl/common/common.f -F rtl/cov/cov.f \
	  dv/checkers/ayb_cov_chk.sv dv/unit/cov/ayb_cov_tb.sv
	$(COV_BUILD)/obj/ayb_cov_tb +verilator+rand+reset+2 +verilator+seed+$(COV_SEED) \
	  +log=$(COV_BUILD)/cov_run.log +verilator+coverage+file+$(COV_BUILD)/coverage.dat
	$(PYTHON) dv/unit/cov/cov_expect.py $(COV_BUILD)/cov_run.log
	echo "test-cov ok" > $(COV_BUILD)/record.txt

TEST_TARGETS += test-cov
