# Penstemon-TLB OpenROAD flow configuration (ASAP7)
#
# PST_BUILD selects the build: layout (2 cores, 2 slices) or full.

PST_BUILD ?= layout
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
PST_ROOT := $(abspath $(SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME = pst_top
export DESIGN_NICKNAME = pst_$(PST_BUILD)

export VERILOG_FILES = $(filter-out $(PST_ROOT)/rtl/pst_sram_1p.v, \
    $(addprefix $(PST_ROOT)/,$(shell grep -v '^+incdir' $(PST_ROOT)/rtl/pst_full.f))) \
    $(PST_ROOT)/syn/pst_sram_1p_asap7.v
export VERILOG_INCLUDE_DIRS = $(PST_ROOT)/rtl/include
export SDC_FILE = $(PST_ROOT)/syn/constraint.sdc

ifeq ($(PST_BUILD),layout)
export VERILOG_TOP_PARAMS = NUM_CORES 2 NUM_SLICES 2
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# SRAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export SKIP_LAST_GASP = 1
