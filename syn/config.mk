# OpenROAD flow configuration of the whole block on ASAP7.
export DESIGN_NAME = ayb_top
export DESIGN_NICKNAME = ayb_top
export PLATFORM = asap7

export SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES = $(shell $(SYN_DIR)/flist.sh $(RTL_DIR)/ayb.f)
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)/include
export VERILOG_DEFINES = -D AYB_ASAP7_MACROS
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# RAM MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
