TB_BUILD := $(BUILD)/tb
TB_BIN := $(TB_BUILD)/obj/ayb_tb
TB_CHECKERS ?= $(wildcard dv/checkers/*.sv)
TB_SOURCES := dv/tb/ayb_tb_pkg.sv $(TB_CHECKERS) dv/tb/ayb_tb.sv
TB_JOBS ?= 2

# test:seed
TB_TESTS := \
	regs_basic:1 \
	random_config:1 random_config:2 random_config:3 random_config:4 \
	delay_max:1 \
	swap_manual:1 swap_manual:2 \
	beam_reconfig:1 \
	saturation:1 \
	gaps_mismatch:1 gaps_mismatch:2 \
	reset_traffic:1 \
	shift_release:1 \
	counter_wrap:1 \
	adaptive_rules:1

# Warnings do not stop this build: make lint holds the RTL to -Wall, and the
# testbench build leaves them in build.log. The runs are short, so the C++ is
# compiled at -O1 to keep the build time down.
TB_VFLAGS := --binary --timing --assert -j $(TB_JOBS) --x-assign unique --x-initial unique \
	--timescale 1ps/1ps --top-module ayb_tb -Irtl/include -Idv/tb -Wno-fatal \
	-MAKEFLAGS OPT_FAST=-O1

TEST_TARGETS += test-top

.PHONY: test-top tb-build

tb-build: $(TB_BIN)

$(TB_BIN): $(TB_SOURCES) dv/tb/ayb_tb_tests.svh $(shell find rtl -name '*.v' -o -name '*.vh' -o -name '*.f')
	mkdir -p $(TB_BUILD)
	verilator $(TB_VFLAGS) --Mdir $(TB_BUILD)/obj -o ayb_tb -F $(RTL_F) $(TB_SOURCES) \
		> $(TB_BUILD)/build.log 2>&1 || { tail -40 $(TB_BUILD)/build.log; exit 1; }

test-top: $(TB_BIN)
	@failed=0; logs=""; \
	for entry in $(TB_TESTS); do \
		name=$${entry%%:*}; seed=$${entry##*:}; \
		log=$(TB_BUILD)/$${name}_$${seed}.log; \
		if ! timeout 300 $(TB_BIN) +TEST=$$name +SEED=$$seed +LOG=$$log \
			+verilator+rand+reset+2 +verilator+seed+$$seed > $(TB_BUILD)/$${name}_$${seed}.out 2>&1; then \
			echo "FAIL $$name seed $$seed: simulation ended with an error"; \
			grep -m 5 -E "Error|ERROR|Assertion" $(TB_BUILD)/$${name}_$${seed}.out | sed 's/^/    /'; \
			failed=1; \
		fi; \
		logs="$$logs $$log"; \
	done; \
	$(PYTHON) dv/model/check_stream.py -v $$logs || failed=1; \
	exit $$failed
