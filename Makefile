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

# Verilator groups its C++ files by the job count unless told not to. A build
# with another -j, or with a one-line RTL change, would then miss the cache for
# a whole group instead of one file.
CACHE_VFLAGS := --output-groups 0

TEST_TARGETS :=

-include dv/tb/tests.mk
-include dv/unit/cov/cov.mk
-include dv/unit/fp/fp.mk
-include dv/unit/solver/solver.mk
-include sw/header.mk
-include dv/coverage/coverage.mk
-include dv/mutants/mutants.mk
-include formal/formal.mk
-include dv/gate/gate.mk

.PHONY: all lint test elab clean
all: lint test elab

lint:
	verilator --lint-only -Wall --top-module $(TOP) -F $(RTL_F)
	slang --top $(TOP) -F $(RTL_F)

# The test targets run side by side, so that the unit tests' builds and their
# few simulations overlap the top-level runs instead of following them. Each
# target's output is printed in one piece when it ends, and every target runs
# even after another has failed.
test:
	@$(MAKE) --no-print-directory -k -j $(words $(TEST_TARGETS)) --output-sync=target $(TEST_TARGETS)

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

clean:
	rm -rf $(BUILD)

# SYNTHESIS (outside CI)
# make synth runs the OpenROAD flow's Yosys step on every part of SYNTH_TOP, each in
# its own run with the parts below it as black boxes, stitches the netlists and
# times the result at the slow corner. SYNTH_TOP=ayb_<unit> does the same for one
# unit.
FLOW_HOME ?= /opt/orfs/flow
SYNTH_TOP ?= ayb_top
NUM_CORES ?= $(shell nproc)
SYN_WORK := $(abspath $(BUILD))/syn
SYN_REPORTS := $(SYN_WORK)/reports/asap7/$(SYNTH_TOP)/stitched
SYN_NETLIST := $(SYN_REPORTS)/$(SYNTH_TOP).v
SYN_FLOW := $(MAKE) --no-print-directory -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) NUM_CORES=$(NUM_CORES) \
  FLOW_VARIANT=part

# PARTS
# A module used many times is mapped once in its own run and instantiated by
# its parent: the combiner's tap product (256) and lane (4), the ingest
# calibration (32) and alignment line (16), the covariance MAC (33) and the
# solver lane (8). The solver's column buffers are one large mux that ABC maps in
# its own run. The rest of each unit is mapped around them.
SYNTH_UNITS := ayb_ingest ayb_presteer ayb_combiner ayb_wbank ayb_cov ayb_solver \
  ayb_regs
SYNTH_SUBPARTS.ayb_combiner := ayb_cmb_prod ayb_cmb_lane
SYNTH_SUBPARTS.ayb_cmb_lane := ayb_cmb_prod
SYNTH_SUBPARTS.ayb_ingest := ayb_ingest_cal ayb_ingest_align
SYNTH_SUBPARTS.ayb_cov := ayb_cov_mac
SYNTH_SUBPARTS.ayb_solver := ayb_solver_colbuf ayb_solver_lane
ifeq ($(SYNTH_TOP),ayb_top)
  SYNTH_PARTS := $(foreach unit,$(SYNTH_UNITS),$(SYNTH_SUBPARTS.$(unit)) $(unit)) ayb_top
else
  SYNTH_PARTS := $(SYNTH_SUBPARTS.$(SYNTH_TOP)) $(SYNTH_TOP)
endif

.PHONY: synth synth-parts
synth-parts:
	mkdir -p $(SYN_WORK)
	set -o pipefail; for part in $(SYNTH_PARTS); do \
	  echo "== synthesis of $$part"; \
	  TMPDIR=/tmp $(SYN_FLOW) SYNTH_TOP=$$part \
	    $(SYN_WORK)/results/asap7/$$part/part/1_2_yosys.v > $(SYN_WORK)/$${part}_synth.log 2>&1 \
	    || { tail -20 $(SYN_WORK)/$${part}_synth.log; exit 1; }; \
	  test -s $(SYN_WORK)/results/asap7/$$part/part/1_2_yosys.v \
	    && test -s $(SYN_WORK)/reports/asap7/$$part/part/synth_stat.txt \
	    || { echo "no netlist or statistics of $$part"; exit 1; }; \
	done

# A repeated part without parts of its own enters the timing of its parent as
# its own timing model, so the timer holds the rest of the block in memory.
SYNTH_ABSTRACTS := $(filter-out $(SYNTH_TOP),$(filter ayb_cmb_prod ayb_ingest_cal \
  ayb_ingest_align ayb_cov_mac ayb_solver_lane,$(SYNTH_PARTS)))
SYN_ABSTRACT_DIR := $(SYN_WORK)/abstract
SYN_STITCHED := $(filter-out $(SYNTH_ABSTRACTS),$(SYNTH_PARTS))
SYN_STA_SETUP := export TIMING_LIBS="$$($(SYN_FLOW) SYNTH_TOP=$(SYNTH_TOP) print-LIB_FILES \
	  | sed -n 's/^LIB_FILES: //p')"; \
	  test -n "$$TIMING_LIBS" || exit 1; \
	  export TIMING_SDC=$(abspath syn/constraint.sdc)
SYN_STA := sta -no_init -no_splash -exit syn/timing.tcl

synth: synth-parts
	mkdir -p $(SYN_REPORTS) $(SYN_ABSTRACT_DIR)
	rm -f $(SYN_REPORTS)/summary.txt $(SYN_NETLIST)
	set -o pipefail; $(SYN_STA_SETUP); for part in $(SYNTH_ABSTRACTS); do \
	  rm -f $(SYN_ABSTRACT_DIR)/$$part.*; \
	  syn/stitch.sh $(SYN_ABSTRACT_DIR)/$$part.v $$part \
	    $(SYN_WORK)/results/asap7/$$part/part/1_2_yosys.v || exit 1; \
	  TIMING_TOP=$$part TIMING_NETLIST=$(SYN_ABSTRACT_DIR)/$$part.v \
	  TIMING_SUMMARY=$(SYN_ABSTRACT_DIR)/$$part.summary.txt \
	  TIMING_MODEL=$(SYN_ABSTRACT_DIR)/$$part.lib \
	  TIMING_MODEL_COUNTS=$(SYN_ABSTRACT_DIR)/$$part.counts \
	  $(SYN_STA) > $(SYN_ABSTRACT_DIR)/$$part.timing.rpt 2>&1 \
	    || { tail -20 $(SYN_ABSTRACT_DIR)/$$part.timing.rpt; exit 1; }; \
	  test -s $(SYN_ABSTRACT_DIR)/$$part.lib && test -s $(SYN_ABSTRACT_DIR)/$$part.counts \
	    || exit 1; \
	  cat $(SYN_ABSTRACT_DIR)/$$part.summary.txt; \
	done
	STITCH_ABSTRACTS="$(SYNTH_ABSTRACTS)" syn/stitch.sh $(SYN_NETLIST) $(SYNTH_TOP) \
	  $(foreach part,$(SYN_STITCHED),$(SYN_WORK)/results/asap7/$(part)/part/1_2_yosys.v)
	set -o pipefail; $(SYN_STA_SETUP); TIMING_TOP=$(SYNTH_TOP) TIMING_NETLIST=$(SYN_NETLIST) \
	  TIMING_SUMMARY=$(SYN_REPORTS)/summary.txt \
	  TIMING_ABSTRACTS="$(foreach part,$(SYNTH_ABSTRACTS),$(SYN_ABSTRACT_DIR)/$(part).lib \
	    $(SYN_ABSTRACT_DIR)/$(part).counts)" \
	  $(SYN_STA) 2>&1 | tee $(SYN_REPORTS)/timing.rpt
	test -s $(SYN_REPORTS)/summary.txt
	cp $(SYN_REPORTS)/summary.txt $(abspath $(BUILD))/$(SYNTH_TOP)_summary.txt
	cat $(SYN_REPORTS)/summary.txt

include syn/pnr.mk
