# Penstemon-TLB flow configuration

# Select the build and its size
PST_BUILD ?= layout
PST_SIZE ?= normal
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
PST_ROOT := $(abspath $(SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NICKNAME = pst_$(PST_BUILD)$(if $(filter reduced,$(PST_SIZE)),_reduced)

ifeq ($(PST_BUILD),full)
export DESIGN_NAME = pst_top
else ifeq ($(PST_BUILD),layout)
export DESIGN_NAME = pst_top
export VERILOG_TOP_PARAMS = NUM_CORES 2 NUM_SLICES 2
else ifeq ($(PST_BUILD)-$(PST_SIZE),l1tlb-normal)
export DESIGN_NAME = pst_l1tlb
export VERILOG_TOP_PARAMS = ENTRIES 48 NUM_PORTS 2 IS_ITLB 0
else ifeq ($(PST_BUILD)-$(PST_SIZE),l1tlb-reduced)
export DESIGN_NAME = pst_l1tlb
export VERILOG_TOP_PARAMS = ENTRIES 16 NUM_PORTS 1 IS_ITLB 1
else ifeq ($(PST_BUILD)-$(PST_SIZE),l2slice-normal)
export DESIGN_NAME = pst_l2slice
export VERILOG_TOP_PARAMS = NUM_CORES 2
else ifeq ($(PST_BUILD)-$(PST_SIZE),l2slice-reduced)
export DESIGN_NAME = pst_l2slice
export VERILOG_TOP_PARAMS = NUM_CORES 2 NUM_MSHRS 4 NUM_WAITERS 8
else ifeq ($(PST_BUILD)-$(PST_SIZE),walk-normal)
export DESIGN_NAME = pst_walk
export VERILOG_TOP_PARAMS = NUM_SLICES 2 NUM_WALKERS 8
else ifeq ($(PST_BUILD)-$(PST_SIZE),walk-reduced)
export DESIGN_NAME = pst_walk
export VERILOG_TOP_PARAMS = NUM_SLICES 2 NUM_WALKERS 2
else
$(error PST_BUILD must be full, layout, l1tlb, l2slice or walk, and PST_SIZE normal or reduced for a unit)
endif

# Sources
export VERILOG_FILES = $(filter-out $(PST_ROOT)/rtl/pst_sram_1p.v, \
    $(addprefix $(PST_ROOT)/,$(shell grep -v '^+incdir' $(PST_ROOT)/rtl/pst_full.f))) \
    $(PST_ROOT)/syn/pst_sram_1p_asap7.v
export VERILOG_INCLUDE_DIRS = $(PST_ROOT)/rtl/include
export SDC_FILE = $(PST_ROOT)/syn/constraint.sdc

# Read the RTL as Verilog-2005, because slang otherwise takes SystemVerilog keywords
# such as global as reserved words.
export SYNTH_SLANG_ARGS = --map-keyword-version 1364-2005+$(PST_ROOT)/rtl/*.v,$(PST_ROOT)/syn/*.v

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# Allow flop arrays up to 16 kbit, because the L1 entries and the walk caches
# compare every entry in one cycle. RAMs go to macros through pst_sram_1p.
export SYNTH_MEMORY_MAX_BITS = 16384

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

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export SKIP_LAST_GASP = 1
