# Penstemon-TLB flow configuration

# Select the build and its size
PST_BUILD ?= layout
PST_SIZE ?= normal
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
PST_ROOT := $(abspath $(SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NICKNAME = pst_$(PST_BUILD)$(if $(filter reduced,$(PST_SIZE)),_reduced)

# Each unit build is the unit of the layout build (2 cores, 2 slices) as its own
# top; the reduced size keeps a unit under about 40,000 cells for layout.
UNIT_TOP_l1tlb := pst_l1tlb
UNIT_TOP_itlb := pst_l1tlb
UNIT_TOP_l2slice := pst_l2slice
UNIT_TOP_xbar := pst_xbar
UNIT_TOP_walk := pst_walk
UNIT_TOP_pwc := pst_pwc
UNIT_TOP_adupd := pst_adupd
UNIT_TOP_axi := pst_axi
UNIT_TOP_sdn := pst_sdn
UNIT_TOP_csr := pst_csr
UNIT_TOP_ras := pst_ras

UNIT_PARAMS_l1tlb-normal := ENTRIES 48 NUM_PORTS 2 IS_ITLB 0
UNIT_PARAMS_l1tlb-reduced := ENTRIES 8 NUM_PORTS 2 IS_ITLB 0
UNIT_PARAMS_itlb-normal := ENTRIES 32 NUM_PORTS 1 IS_ITLB 1
UNIT_PARAMS_itlb-reduced := ENTRIES 8 NUM_PORTS 1 IS_ITLB 1
UNIT_PARAMS_l2slice-normal := NUM_CORES 2
UNIT_PARAMS_l2slice-reduced := NUM_CORES 2 NUM_MSHRS 4 NUM_WAITERS 8
UNIT_PARAMS_xbar-normal := NUM_CORES 2 NUM_SLICES 2
UNIT_PARAMS_xbar-reduced := NUM_CORES 2 NUM_SLICES 2
UNIT_PARAMS_walk-normal := NUM_SLICES 2 NUM_WALKERS 8
UNIT_PARAMS_walk-reduced := NUM_SLICES 2 NUM_WALKERS 2
UNIT_PARAMS_pwc-normal := S1WC_ENTRIES 64 S2WC_ENTRIES 64 NTLB_ENTRIES 64
UNIT_PARAMS_pwc-reduced := S1WC_ENTRIES 8 S2WC_ENTRIES 8 NTLB_ENTRIES 8
UNIT_PARAMS_adupd-normal := NUM_WALKERS 8
UNIT_PARAMS_adupd-reduced := NUM_WALKERS 8
UNIT_PARAMS_axi-normal :=
UNIT_PARAMS_axi-reduced :=
UNIT_PARAMS_sdn-normal := NUM_CORES 2 NUM_SLICES 2
UNIT_PARAMS_sdn-reduced := NUM_CORES 2 NUM_SLICES 2
UNIT_PARAMS_csr-normal := NUM_CORES 2 NUM_SLICES 2 NUM_WALKERS 8
UNIT_PARAMS_csr-reduced := NUM_CORES 2 NUM_SLICES 2 NUM_WALKERS 8
UNIT_PARAMS_ras-normal := NUM_CORES 2 NUM_SLICES 2
UNIT_PARAMS_ras-reduced := NUM_CORES 2 NUM_SLICES 2

ifeq ($(PST_BUILD),full)
export DESIGN_NAME = pst_top
else ifeq ($(PST_BUILD),layout)
export DESIGN_NAME = pst_top
export VERILOG_TOP_PARAMS = NUM_CORES 2 NUM_SLICES 2
else ifneq ($(UNIT_TOP_$(PST_BUILD)),)
export DESIGN_NAME = $(UNIT_TOP_$(PST_BUILD))
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS_$(PST_BUILD)-$(PST_SIZE))
else
$(error PST_BUILD must be full, layout or a unit ($(patsubst UNIT_TOP_%,%,$(filter UNIT_TOP_%,$(.VARIABLES)))))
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

# Spread the pins over two layers each way and at least four tracks apart.
# The small units have up to 950 ports on a die of about 35 um, and pins on
# every second track of one layer stalled detailed routing along the edges.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks

# Repair hold to 5 ps above zero, because routing takes a few picoseconds of
# the margin that placement-time repair leaves (-1.8 ps at the end of a layout
# repaired to zero). A margin of 20 ps padded nearly every flop-to-flop path
# and stopped clock tree synthesis at the resizer's buffer limit.
export HOLD_SLACK_MARGIN = 5
