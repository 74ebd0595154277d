SOLVER_BUILD := $(BUILD)/solver

.PHONY: test-solver
TEST_TARGETS += test-solver

# The corner cases run in a second simulation of the same build, from random
# power-up state. The constraint check also runs alone on vectors at its
# tolerance, which the solves do not reach. The coverage files are merged into
# the one that make coverage reads.
test-solver:
	rm -f $(SOLVER_BUILD)/record.txt $(SOLVER_BUILD)/coverage*.dat
	mkdir -p $(SOLVER_BUILD)
	verilator --binary --timing --assert -j $(shell nproc) $(COVERAGE_VFLAGS) $(CACHE_VFLAGS) \
	  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
	  --top-module tb_solver --Mdir $(SOLVER_BUILD)/obj_dir -o tb_solver \
	  +incdir+rtl/include -F rtl/common/common.f \
	  -F rtl/solver/solver.f dv/checkers/ayb_solver_chk.sv dv/unit/solver/tb_solver.sv
	$(PYTHON) dv/unit/solver/run_solver.py --sim $(SOLVER_BUILD)/obj_dir/tb_solver \
	  --work $(SOLVER_BUILD)/run \
	  --sim-args "+verilator+coverage+file+$(SOLVER_BUILD)/coverage_main.dat $(SOLVER_RUN_ARGS)"
	$(PYTHON) dv/unit/solver/run_solver.py --set corner --sim $(SOLVER_BUILD)/obj_dir/tb_solver \
	  --work $(SOLVER_BUILD)/corner \
	  --sim-args "+verilator+rand+reset+2 +verilator+seed+3 \
	  +verilator+coverage+file+$(SOLVER_BUILD)/coverage_corner.dat $(SOLVER_RUN_ARGS)"
	verilator --binary --timing --assert -j $(shell nproc) $(COVERAGE_VFLAGS) $(CACHE_VFLAGS) \
	  -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_check --Mdir $(SOLVER_BUILD)/check_obj_dir -o tb_check \
	  rtl/solver/ayb_solver_check.v dv/unit/solver/tb_check.sv
	$(PYTHON) dv/unit/solver/run_check.py --sim $(SOLVER_BUILD)/check_obj_dir/tb_check \
	  --work $(SOLVER_BUILD)/check \
	  --sim-args "+verilator+coverage+file+$(SOLVER_BUILD)/coverage_check.dat $(SOLVER_RUN_ARGS)"
	verilator_coverage --write $(SOLVER_BUILD)/coverage.dat \
	  $(SOLVER_BUILD)/coverage_main.dat $(SOLVER_BUILD)/coverage_corner.dat \
	  $(SOLVER_BUILD)/coverage_check.dat
	echo "test-solver ok" > $(SOLVER_BUILD)/record.txt
