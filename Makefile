# Ayacucho-ABF build and test entry points.
SHELL := /bin/bash
BUILD ?= build
RTL_F := rtl/ayb.f
TOP := ayb_top
PYTHON ?= python3
export PYTHON

# Every simulation build carries line coverage, so make coverage reads the data
# of the test runs instead of building and running everything again.
COVERAGE_VFLAGS := --coverage-line

# COMPILER CACHE
# Verilator's generated makefile picks up OBJCACHE. The cache sits in the build
# folder because CI starts with an empty home folder, and the mutant builds
# share it, so each recompiles only the files that its fault changes.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros
endif

TEST_TARGETS :=

-include dv/tb/tests.mk
-include dv/unit/cov/cov.mk
-include dv/unit/fp/fp.mk
-include dv/unit/solver/solver.mk
-include sw/header.mk
-include dv/coverage/coverage.mk
-include dv/mutants/mutants.mk
-include formal/formal.mk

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

# SYNTHESIS (outside CI)
# make synth runs the OpenROAD flow's synthesis on ayb_top, or on one unit with
# SYNTH_TOP=ayb_<unit>, then times the netlist at the slow corner.
FLOW_HOME ?= /opt/orfs/flow
SYNTH_TOP ?= ayb_top
NUM_CORES ?= $(shell nproc)
SYN_WORK := $(abspath $(BUILD))/syn
SYN_RESULTS := $(SYN_WORK)/results/asap7/$(SYNTH_TOP)/base
SYN_REPORTS := $(SYN_WORK)/reports/asap7/$(SYNTH_TOP)/base
SYN_FLOW := $(MAKE) --no-print-directory -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) \
  SYNTH_TOP=$(SYNTH_TOP) NUM_CORES=$(NUM_CORES)

.PHONY: synth
synth:
	mkdir -p $(SYN_WORK)
	set -o pipefail; TMPDIR=/tmp $(SYN_FLOW) synth 2>&1 | tee $(SYN_WORK)/$(SYNTH_TOP)_synth.log
	test -s $(SYN_RESULTS)/1_2_yosys.v
	test -s $(SYN_REPORTS)/synth_stat.txt
	rm -f $(SYN_REPORTS)/summary.txt
	set -o pipefail; libs="$$($(SYN_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')"; \
	  test -n "$$libs"; \
	  TIMING_LIBS="$$libs" TIMING_TOP=$(SYNTH_TOP) \
	  TIMING_NETLIST=$(SYN_RESULTS)/1_2_yosys.v TIMING_SDC=$(abspath syn/constraint.sdc) \
	  TIMING_SUMMARY=$(SYN_REPORTS)/summary.txt \
	  sta -no_init -no_splash -exit syn/timing.tcl 2>&1 | tee $(SYN_REPORTS)/timing.rpt
	test -s $(SYN_REPORTS)/summary.txt
	cp $(SYN_REPORTS)/summary.txt $(abspath $(BUILD))/$(SYNTH_TOP)_summary.txt
	cat $(SYN_REPORTS)/summary.txt
