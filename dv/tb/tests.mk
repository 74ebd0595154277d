TB_BUILD := $(BUILD)/tb
TB_BIN := $(TB_BUILD)/obj/ayb_tb
TB_CHECKERS ?= $(wildcard dv/checkers/*.sv)
TB_SOURCES := dv/tb/ayb_tb_pkg.sv $(TB_CHECKERS) dv/tb/ayb_tb.sv
TB_JOBS ?= $(shell nproc)
TB_PAR ?= $(shell nproc)
ADAPT_DIR := $(TB_BUILD)/adaptive

# Python checks run on one OpenBLAS thread, because the extra threads spin while
# they wait and cost several times the CPU time of the check itself.
OPENBLAS_NUM_THREADS ?= 1
export OPENBLAS_NUM_THREADS

# test:seed
TB_TESTS := \
	regs_basic:1 \
	random_config:1 random_config:2 random_config:3 random_config:4 \
	delay_max:1 \
	swap_manual:1 swap_manual:2 \
	beam_reconfig:1 \
	saturation:1 \
	gaps_mismatch:1 gaps_mismatch:2 \
	reset_traffic:1 reset_traffic:2 \
	shift_release:1 \
	counter_wrap:1 \
	adaptive_rules:1
TB_TESTS += \
	adapt_sinr1:1 adapt_sinr2:1 adapt_sinr3:1 adapt_sinr1:2 adapt_sinr2:2 \
	adapt_time:1 adapt_kseq:1 \
	adapt_fallback_qw:1 adapt_dead:1 adapt_full:1 \
	adapt_swap_last:1 adapt_reset:1 adapt_abort:1 adapt_reconfig:1 \
	adapt_ttd_refuse:1 adapt_commit_window:1 adapt_commit_rules:1 \
	adapt_preset:1 adapt_arm_cancel:1 adapt_partial_update:1
TB_TESTS += regs_map:1 regs_strobe:1 regs_refuse:1 regs_live:1 int_sources:1 int_engine:1 reset_alone:1 reset_solve:1 abort_engine:1
TB_TESTS += round_floor:1 scale_strobe:1

# second seeds
TB_TESTS += regs_basic:2 delay_max:2 beam_reconfig:2 saturation:2 shift_release:2 counter_wrap:2 \
	adaptive_rules:2 scale_strobe:2 shadow_hold_two:2
TB_TESTS += regs_map:2 regs_strobe:2 regs_refuse:2 regs_live:2 int_sources:2 int_engine:2 \
	reset_alone:2 reset_solve:2 reset_solve_both:2 reset_solve_beam1:2 abort_engine:2 \
	regs_strobe_qw:2 regs_strobe_c:2
TB_TESTS += adapt_sinr3:2 adapt_time:2 adapt_kseq:2 adapt_fallback_qw:2 adapt_dead:2 adapt_full:2 \
	adapt_swap_last:2 adapt_reset:2 adapt_abort:2 adapt_reconfig:2 adapt_ttd_refuse:2 \
	adapt_commit_window:2 adapt_commit_rules:2 adapt_preset:2 adapt_arm_cancel:2 \
	adapt_partial_update:2

# Warnings do not stop this build: make lint holds the RTL to -Wall, and the
# testbench build leaves them in build.log. The C++ is split into many files so
# that the compile runs on every core.
TB_VFLAGS := --binary --timing --assert -j $(TB_JOBS) --x-assign unique --x-initial unique \
	--timescale 1ps/1ps --top-module ayb_tb -Irtl/include -Idv/tb -Wno-fatal \
	--output-split 3000 --output-split-cfuncs 2000 $(CACHE_VFLAGS) \
	-MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O2

# With TB_MACROS=1 the RAM wrappers take the ASAP7 macros, simulated by their
# models in dv/gate. Such a build needs a BUILD folder of its own.
ifeq ($(TB_MACROS),1)
TB_SOURCES := dv/tb/ayb_tb_pkg.sv $(TB_CHECKERS) dv/gate/fakeram7_64x256.v \
	dv/gate/fakeram7_256x32.v dv/gate/fakeregfile_128x64.v dv/tb/ayb_tb.sv
TB_VFLAGS += +define+AYB_ASAP7_MACROS
endif

TEST_TARGETS += test-model-adaptive test-top

.PHONY: test-top tb-build test-model-adaptive

tb-build: $(TB_BIN)

$(TB_BIN): $(TB_SOURCES) $(wildcard dv/tb/*.svh) $(shell find rtl -name '*.v' -o -name '*.vh' -o -name '*.f')
	mkdir -p $(TB_BUILD)
	verilator $(TB_VFLAGS) $(COVERAGE_VFLAGS) --Mdir $(TB_BUILD)/obj -o ayb_tb -F $(RTL_F) $(TB_SOURCES) \
		> $(TB_BUILD)/build.log 2>&1 || { tail -40 $(TB_BUILD)/build.log; exit 1; }

# one scenario folder per seed of an adaptive test
ADAPT_SEEDS = $(sort $(foreach entry,$(filter adapt_%,$(TB_TESTS)),$(lastword $(subst :, ,$(entry)))))
ADAPT_STAMPS = $(foreach seed,$(ADAPT_SEEDS),$(ADAPT_DIR)/seed$(seed)/adapt_i3.info)

# Each run writes its own coverage data, and the record tells make coverage
# which runs these are and whether they passed. The runs start longest first, by
# the seconds of the last run in this build folder or else by the committed
# table, which is refreshed by copying the last run's seconds over it.
TB_SECONDS := dv/tb/run_seconds.txt

test-top: $(TB_BIN) $(ADAPT_STAMPS)
	rm -rf $(TB_BUILD)/coverage $(TB_BUILD)/record.txt
	mkdir -p $(TB_BUILD)/coverage
	set -o pipefail; \
	if $(PYTHON) -u dv/tb/run_tests.py --bin $(TB_BIN) --out $(TB_BUILD) --jobs $(TB_PAR) \
		--adapt-dir $(ADAPT_DIR) --seconds $(TB_SECONDS) --seconds $(TB_BUILD)/run_seconds.txt \
		--record-seconds $(TB_BUILD)/run_seconds.txt \
		--run-args '+verilator+coverage+file+$(TB_BUILD)/coverage/{name}_{seed}.dat $(TB_RUN_ARGS)' \
		-v $(TB_TESTS) | tee $(TB_BUILD)/test-top.out; then result=ok; else result=failed; fi; \
	printf 'test-top %s\ntests %s\n' $$result "$(strip $(TB_TESTS))" > $(TB_BUILD)/record.txt; \
	test $$result = ok

# ADAPTIVE SCENARIOS
$(ADAPT_DIR)/seed%/adapt_i3.info: dv/model/ayb_model/scenario.py dv/model/check_adaptive.py
	$(PYTHON) dv/model/check_adaptive.py --generate $(ADAPT_DIR)/seed$* --seed $*

test-model-adaptive:
	$(PYTHON) dv/model/test_model_adaptive.py

TB_TESTS += regs_strobe_qw:1 regs_strobe_c:1 reset_solve_both:1 reset_solve_beam1:1 shadow_hold_two:1
TB_TESTS += meet_arm:1 meet_arm:2 meet_preset:1 meet_preset:2 meet_reset_hold:1
TB_TESTS += adapt_meet_end:1 adapt_meet_last:1 adapt_meet_write:1 adapt_meet_commit:1 \
	adapt_meet_engine:1
TB_TESTS += adapt_meet_take:1 adapt_meet_done:1 adapt_meet_point:1 \
	adapt_meet_solve_end:1
TB_TESTS += reset_first:1 reset_first:2 adapt_clear_alone:1 adapt_clear_both:1 \
	adapt_clear_alone:2 adapt_clear_both:2
TB_TESTS += adapt_clear_swap:1 adapt_clear_swap:2
TB_TESTS += adapt_abort_restart:1 adapt_leave_fault:1
TB_TESTS += adapt_gap_clear:1 adapt_gap_late:1
TB_TESTS += adapt_dead_first:1 adapt_dead_first:2 adapt_dead_last:1 adapt_dead_last:2 \
	adapt_beam1_fault:1 adapt_beam1_fault:2
TB_TESTS += adapt_meet_done_both:1 adapt_meet_abort_both:1 adapt_meet_point_both:1 \
	adapt_pivot_last:1
TB_TESTS += adapt_gap_mismatch:1 adapt_meet_control:1 adapt_range_fault:1
TB_TESTS += adapt_commit_bound:1 adapt_commit_gap:1 adapt_commit_point:1 adapt_status_edges:1
TB_TESTS += adapt_interval_behind:1
TB_TESTS += adapt_status_change:1 adapt_meet_solve_end_beam1:1 adapt_meet_done_beam1:1 int_edges:1
TB_TESTS += adapt_meet_meta:1
TB_TESTS += adapt_hold_sweep:1
TB_TESTS += swap_disabled_arm:1 swap_disabled_arm:2
TB_TESTS += adapt_dependent:1 adapt_dependent:2 adapt_low_power:1 adapt_low_power:2
TB_TESTS += adapt_abort_commit:1 adapt_abort_commit:2

# SOAK (outside CI)
# Every test whose stimulus depends on +SEED, on SOAK_SEEDS seeds from SOAK_FIRST.
# round_floor replays fixed patterns, so a seed changes only its power-up state.
SOAK_SEEDS ?= 20
SOAK_FIRST ?= 1
SOAK_TESTS ?= $(filter-out round_floor,$(sort $(foreach entry,$(TB_TESTS),$(firstword $(subst :, ,$(entry))))))
SOAK_SEED_LIST = $(shell seq $(SOAK_FIRST) $$(($(SOAK_FIRST) + $(SOAK_SEEDS) - 1)))
SOAK_BUILD := $(TB_BUILD)/soak

.PHONY: test-soak
test-soak: $(TB_BIN) $(if $(filter adapt_%,$(SOAK_TESTS)),$(foreach seed,$(SOAK_SEED_LIST),$(ADAPT_DIR)/seed$(seed)/adapt_i3.info))
	rm -rf $(SOAK_BUILD)
	mkdir -p $(SOAK_BUILD)
	set -o pipefail; $(PYTHON) -u dv/tb/run_tests.py --bin $(TB_BIN) --out $(SOAK_BUILD) --jobs $(TB_PAR) \
		--adapt-dir $(ADAPT_DIR) --check-each --drop-passed \
		--run-args '+verilator+coverage+file+/dev/null $(TB_RUN_ARGS)' \
		$(foreach name,$(SOAK_TESTS),$(addprefix $(name):,$(SOAK_SEED_LIST))) | tee $(SOAK_BUILD)/soak.out
