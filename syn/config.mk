# OpenROAD flow configuration of the block or of one unit on ASAP7.
export SYNTH_TOP ?= ayb_top
export DESIGN_NAME = $(SYNTH_TOP)
export DESIGN_NICKNAME = $(SYNTH_TOP)
export PLATFORM = asap7

export SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

# SOURCES
# A unit with its own list under rtl/ is read alone with the shared pieces, and a
# part of the combiner or the solver with its unit's list. Any other module is read from the
# whole list.
SYNTH_UNIT := $(patsubst ayb_%,%,$(SYNTH_TOP))
ifneq ($(filter ayb_cmb_%,$(SYNTH_TOP)),)
  SYNTH_UNIT := combiner
endif
ifneq ($(filter ayb_solver_%,$(SYNTH_TOP)),)
  SYNTH_UNIT := solver
endif
# Parts of make synth read only their unit's list, so that a change elsewhere
# does not map them again.
ifeq ($(FLOW_VARIANT),part)
  ifneq ($(filter ayb_ingest_%,$(SYNTH_TOP)),)
    SYNTH_UNIT := ingest
  endif
  ifneq ($(filter ayb_cov_%,$(SYNTH_TOP)),)
    SYNTH_UNIT := cov
  endif
endif
SYNTH_UNIT_LIST := $(RTL_DIR)/$(SYNTH_UNIT)/$(SYNTH_UNIT).f
ifeq ($(SYNTH_TOP),ayb_top)
  SYNTH_LISTS := $(RTL_DIR)/ayb.f
else ifneq ($(wildcard $(SYNTH_UNIT_LIST)),)
  SYNTH_LISTS := $(RTL_DIR)/common/common.f $(SYNTH_UNIT_LIST)
else
  SYNTH_LISTS := $(RTL_DIR)/ayb.f
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# ABC's speed script takes minutes for each MAC-sized module, which rules out
# the whole block on one machine, so the area script maps every run.
export ABC_AREA = 1
export VERILOG_FILES := $(shell $(SYN_DIR)/flist.sh $(SYNTH_LISTS))
ifneq ($(.SHELLSTATUS),0)
  $(error source lists of $(SYNTH_TOP) are incomplete)
endif
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)/include
export VERILOG_DEFINES = -D AYB_ASAP7_MACROS
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# HIERARCHY
# The slang frontend gives every instance its own module, so a module used many
# times is mapped once per instance. make synth therefore synthesizes the block in
# parts (flow variant "part"): each unit, and each repeated module once (combiner
# lane and tap product, ingest calibration and alignment line, covariance MAC,
# solver lane) together with the solver's column buffers, each with the parts
# below it as black boxes, and then stitches the netlists.
export SYNTH_HIERARCHICAL = 1
ifeq ($(FLOW_VARIANT),part)
  ifeq ($(SYNTH_TOP),ayb_top)
    export SYNTH_BLACKBOXES = ayb_ingest ayb_presteer ayb_combiner ayb_wbank ayb_cov \
      ayb_solver ayb_regs
  endif
  ifeq ($(SYNTH_TOP),ayb_combiner)
    export SYNTH_BLACKBOXES = ayb_cmb_lane
  endif
  ifeq ($(SYNTH_TOP),ayb_cmb_lane)
    export SYNTH_BLACKBOXES = ayb_cmb_prod
  endif
  ifeq ($(SYNTH_TOP),ayb_ingest)
    export SYNTH_BLACKBOXES = ayb_ingest_cal ayb_ingest_align
  endif
  ifeq ($(SYNTH_TOP),ayb_cov)
    export SYNTH_BLACKBOXES = ayb_cov_mac
  endif
  ifeq ($(SYNTH_TOP),ayb_solver)
    export SYNTH_BLACKBOXES = ayb_solver_colbuf ayb_solver_lane
  endif
  # The stitch drops the parameters of a part's instances, so a part is mapped
  # at the size its parent uses. The solver's lanes carry 13-bit tags.
  ifeq ($(SYNTH_TOP),ayb_solver_lane)
    export VERILOG_TOP_PARAMS = TAG_W 13
  endif
  # Gate-level parts. The solver's eight sequencers differ only in LANE, so each
  # value is mapped under its own name, and the solver's own logic is mapped as
  # its shell, with every sub-module a black box.
  ifneq ($(filter ayb_solver_seq_lane%,$(SYNTH_TOP)),)
    export DESIGN_NAME = ayb_solver_seq
    export VERILOG_TOP_PARAMS = LANE $(SYNTH_TOP:ayb_solver_seq_lane%=%)
  endif
  ifeq ($(SYNTH_TOP),ayb_solver_shell)
    export DESIGN_NAME = ayb_solver
    export SYNTH_BLACKBOXES = ayb_cfg_store ayb_solver_ctrl ayb_solver_load ayb_solver_seq \
      ayb_solver_lane ayb_solver_pivot ayb_solver_colbuf ayb_solver_gram ayb_solver_back \
      ayb_solver_write
  endif
  # A black box has no size to compare with the keep size, so a part that has
  # black boxes keeps every module.
  ifneq ($(SYNTH_BLACKBOXES),)
    export SYNTH_MINIMUM_KEEP_SIZE =
  endif
endif

# RAM MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# HARD MACROS
# A module laid out with PNR_BLOCK=1 gets the platform's block power grid, with
# its M5 stripes as pins, and the flow writes its abstract (LEF and one Liberty
# model per corner) after the final report. A parent laid out with PNR_MACROS
# takes those modules as black boxes in synthesis and places their abstracts as
# macros on the platform's grid for blocks.
ifeq ($(PNR_BLOCK),1)
  export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
  # The abstract blocks every layer that the block uses, and the parent's grid
  # crosses the macro on M6, so a block routes on M5 and below.
  export MAX_ROUTING_LAYER = M5
endif
PNR_MACRO_DIRS := $(foreach macro,$(PNR_MACROS),$(abspath $(WORK_HOME)/..)/$(macro)_block/results/asap7/$(macro)/base)
ifneq ($(PNR_MACROS),)
  export PDN_TCL = $(SYN_DIR)/pnr_pdn_blocks.tcl
  # The ring of the grid for blocks needs 1.7 um between core and die.
  export CORE_MARGIN = 2
  export SYNTH_BLACKBOXES += $(PNR_MACROS)
  export SYNTH_MINIMUM_KEEP_SIZE =
  export ADDITIONAL_LEFS += $(join $(addsuffix /,$(PNR_MACRO_DIRS)),$(addsuffix .lef,$(PNR_MACROS)))
  export ADDITIONAL_GDS += $(addsuffix /6_final.gds,$(PNR_MACRO_DIRS))
endif

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) \
  $(join $(addsuffix /,$(PNR_MACRO_DIRS)),$(addsuffix _WC.lib,$(PNR_MACROS)))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) \
  $(join $(addsuffix /,$(PNR_MACRO_DIRS)),$(addsuffix _BC.lib,$(PNR_MACROS)))

export ADDER_MAP_FILE :=

# LAYOUT
# Modules with many ports for their cells get a lower utilization, so that
# the die edge has room for every pin without crowding the router there.
export CORE_UTILIZATION = 40
ifneq ($(filter ayb_regs ayb_wbank,$(SYNTH_TOP)),)
  export CORE_UTILIZATION = 15
endif
ifeq ($(SYNTH_TOP),ayb_cov)
  export CORE_UTILIZATION = 25
endif
# The first adder tree level has 6,401 ports on 4,008 um2 of cells, so its pins need about 900 um of die edge.
ifeq ($(SYNTH_TOP),ayb_cmb_add_level)
  export CORE_UTILIZATION = 8
endif
# The solver's write unit has 8,591 ports on 1,875 um2 of cells. At 2% its die
# edge held every pin, but detailed routing on the 308 um die passed 15 GB. Its
# pins therefore take every track on M4, M5 and M7 instead of every second track
# on M4 and M5, which holds them on a die of 114 um at 15%.
ifeq ($(SYNTH_TOP),ayb_solver_write)
  export CORE_UTILIZATION = 15
  export IO_PLACER_V = M5 M7
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
# Back substitution from its multiplier blocks has 10,468 ports on 9,273 um2 of
# cells and macros, so its pins need about 1,000 um of die edge.
ifeq ($(SYNTH_TOP),ayb_solver_back)
  export CORE_UTILIZATION = 13
endif
# A combiner lane at reduced NUM_DOF is flattened, so that the tree levels fed
# only by zero leaves fold away. Kept as their own modules, they are mapped at
# full size whatever NUM_DOF is.
ifeq ($(SYNTH_TOP),ayb_cmb_lane)
  export SYNTH_HIERARCHICAL = 0
endif
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
# The float blocks are placed 10 um apart at least. With the 2 um halo, the
# macro placer left channels of rows about 1.4 um wide between them, which
# global placement filled and detailed placement could not legalize.
ifneq ($(filter ayb_fp_mul ayb_fp_add,$(PNR_MACROS)),)
  export MACRO_PLACE_HALO = 5 5
endif
export PRE_MACRO_PLACE_TCL = $(SYN_DIR)/pnr_macro_fence.tcl
# The covariance estimator places its macros and pin regions from files. In
# the fence, the macro placer turned RAM pin edges toward each other across
# 4 um channels, which global routing could not clear, and left macros between
# clock tree branches and the port-fed flops they drive.
ifeq ($(SYNTH_TOP),ayb_cov)
  export MACRO_PLACEMENT_TCL = $(SYN_DIR)/pnr_cov_macros.tcl
  export PRE_IO_PLACEMENT_TCL = $(SYN_DIR)/pnr_cov_pins.tcl
endif
export GDS_ALLOW_EMPTY = fake.*
export TNS_END_PERCENT = 100
# Hold is repaired with a margin because extraction after routing can move a
# path that just met hold at the fast corner by a few picoseconds.
export HOLD_SLACK_MARGIN = 25
# The clock tree stage repairs timing in syn/pnr_hold.tcl, with a hold buffer
# budget of up to the cell count instead of the flow's fifth of it.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(SYN_DIR)/pnr_hold.tcl
# The covariance estimator buffers its long clock wires first. Its clock tree
# left 519 ps of skew at WC on unbuffered leaf wires to far flops.
ifeq ($(SYNTH_TOP),ayb_cov)
  export POST_CTS_TCL = $(SYN_DIR)/pnr_cov_cts.tcl
endif
export HOLD_BUFFER_PERCENT = 100
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_corners.tcl
