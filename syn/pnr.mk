# LAYOUT (outside CI)
# make pnr runs the OpenROAD flow from synthesis to the routed and reported
# design on one module, PNR_TOP=ayb_<unit>, in its own work folder. A reduced
# size is set with the module's parameters, for example PNR_PARAMS="NUM_ELEM=1".
# A module that a parent takes as a hard macro is laid out with PNR_BLOCK=1
# first, and the parent with PNR_MACROS="<module> ...". A block holds no other
# block, so a parent names the lowest modules even below an intermediate one
# (the solver lane takes ayb_fp_mul and ayb_fp_add, not ayb_fp_cmsub).
PNR_TOP ?= ayb_regs
PNR_PARAMS ?=
PNR_BLOCK ?= 0
PNR_MACROS ?=
PNR_SPACE := $(subst ,, )
PNR_TAG := $(PNR_TOP)$(subst $(PNR_SPACE),,$(subst =,,$(foreach param,$(PNR_PARAMS),_$(param))))
ifeq ($(PNR_BLOCK),1)
  PNR_TAG := $(PNR_TAG)_block
endif
ifneq ($(PNR_MACROS),)
  PNR_TAG := $(PNR_TAG)_macros
endif
PNR_LAYOUT := $(PNR_TOP) $(PNR_PARAMS) $(if $(filter 1,$(PNR_BLOCK)),block) \
  $(if $(PNR_MACROS),macros:$(subst $(PNR_SPACE),+,$(strip $(PNR_MACROS))))
PNR_ROOT := $(abspath $(BUILD))/pnr
PNR_WORK := $(PNR_ROOT)/$(PNR_TAG)
PNR_FLOW = $(MAKE) --no-print-directory -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) \
  SYNTH_TOP=$(PNR_TOP) NUM_CORES=$(NUM_CORES) \
  PNR_BLOCK=$(PNR_BLOCK) PNR_MACROS="$(PNR_MACROS)" \
  VERILOG_TOP_PARAMS="$(subst =, ,$(PNR_PARAMS))"

# MACRO INSTANCES
# The frontend writes every constant of a black box's body as a parameter of
# its instances, which the timer cannot read. The stitch of make synth drops
# those lists, so it runs on the parent's netlist before the layout reads it.
PNR_NETLIST := $(PNR_WORK)/results/asap7/$(PNR_TOP)/base/1_2_yosys.v
ifneq ($(PNR_MACROS),)
define PNR_MACRO_NETLIST
set -o pipefail; TMPDIR=/tmp $(PNR_FLOW) $(PNR_NETLIST) 2>&1 | tee -a $(PNR_WORK)/flow.log
if grep -q ' #($$' $(PNR_NETLIST); then \
  STITCH_ABSTRACTS="$(PNR_MACROS)" syn/stitch.sh $(PNR_NETLIST) $(PNR_TOP) $(PNR_NETLIST); fi
endef
endif

.PHONY: pnr pnr-synth pnr-clean pnr-report
# A run picks up where an earlier one in the same folder stopped, so run
# pnr-clean first after a change of RTL, configuration or SDC.
pnr:
	mkdir -p $(PNR_WORK)
	echo "$(PNR_LAYOUT)" > $(PNR_WORK)/layout.txt
	: > $(PNR_WORK)/flow.log
	$(PNR_MACRO_NETLIST)
	set -o pipefail; TMPDIR=/tmp $(PNR_FLOW) finish 2>&1 | tee -a $(PNR_WORK)/flow.log
	$(PYTHON) syn/pnr_report.py $(PNR_WORK)
ifeq ($(PNR_BLOCK),1)
	set -o pipefail; TMPDIR=/tmp $(PNR_FLOW) generate_abstract 2>&1 | tee -a $(PNR_WORK)/flow.log
endif

# Synthesis alone, to check a module's size before its layout. A later make
# pnr with the same arguments carries on from this netlist.
pnr-synth:
	mkdir -p $(PNR_WORK)
	echo "$(PNR_LAYOUT)" > $(PNR_WORK)/layout.txt
	: > $(PNR_WORK)/flow.log
	$(PNR_MACRO_NETLIST)
	set -o pipefail; TMPDIR=/tmp $(PNR_FLOW) synth 2>&1 | tee -a $(PNR_WORK)/flow.log
	$(PYTHON) -c 'import sys; sys.path.insert(0, "syn"); import pnr_report as r; \
	  from pathlib import Path; print(r.synth_cells(Path(sys.argv[1]).read_text(), sys.argv[2]), "cells")' \
	  $(PNR_WORK)/reports/asap7/$(PNR_TOP)/base/synth_stat.txt $(PNR_TOP)

pnr-clean:
	rm -rf $(PNR_WORK)

# One line per layout in the build folder
pnr-report:
	$(PYTHON) syn/pnr_report.py $(wildcard $(PNR_ROOT)/*)
