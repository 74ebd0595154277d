FP_BUILD := $(BUILD)/fp
FP_SEED ?= 1

.PHONY: test-fp
test-fp:
	rm -f $(FP_BUILD)/record.txt $(FP_BUILD)/coverage.dat
	mkdir -p $(FP_BUILD)
	$(PYTHON) scripts/rsqrt_seed_table.py | diff - rtl/solver/ayb_fp_rsqrt_seed.v
	verilator --binary --timing --assert -j $(shell nproc) $(COVERAGE_VFLAGS) $(CACHE_VFLAGS) \
	  --top-module tb_fp -Mdir $(FP_BUILD)/obj -o tb_fp \
	  +incdir+rtl/include -F rtl/solver/fp.f dv/unit/fp/tb_fp.sv
	$(PYTHON) dv/unit/fp/run_fp.py --sim $(FP_BUILD)/obj/tb_fp --work $(FP_BUILD)/run \
	  --seed $(FP_SEED) --sim-args +verilator+coverage+file+$(FP_BUILD)/coverage.dat
	$(PYTHON) dv/unit/fp/rsqrt_bound.py
	echo "test-fp ok" > $(FP_BUILD)/record.txt

TEST_TARGETS += test-fp
