# Ayacucho-ABF build and test entry points.
SHELL := /bin/bash
BUILD ?= build
RTL_F := rtl/ayb.f
TOP := ayb_top
PYTHON ?= python3
export PYTHON

TEST_TARGETS :=

-include dv/tb/tests.mk
-include dv/unit/cov/cov.mk
-include dv/unit/fp/fp.mk
-include dv/unit/solver/solver.mk
-include sw/header.mk

.PHONY: all lint test elab clean
all: lint test elab

lint:
	verilator --lint-only -Wall --top-module $(TOP) -F $(RTL_F)
	slang --top $(TOP) -F $(RTL_F)

test: $(TEST_TARGETS)

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

clean:
	rm -rf $(BUILD)
