# ============================================================================
# config.mk : OpenROAD flow configuration, ASAP7
# ============================================================================
# BUILD picks the parameter set, UNIT the module (top for bxm_top). The
# Makefile's synth target passes both.
BUILD ?= large
UNIT  ?= top

SYN_DIR   := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
REPO_DIR  := $(abspath $(SYN_DIR)/..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM           = asap7
export DESIGN_NAME        = bxm_$(UNIT)
export DESIGN_NICKNAME    = $(if $(filter $(UNIT),$(LEAVES)),bxm_$(UNIT),bxm_$(BUILD)_$(UNIT))
export VERILOG_FILES      = $(addprefix $(REPO_DIR)/,$(filter %.v,$(file < $(REPO_DIR)/rtl/bxm.f)))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl/include
export SDC_FILE           = $(SYN_DIR)/bxm.sdc

# Build parameters, passed only to the ones the unit declares
PARAMS_large     := LANES=64 AXI_DW=512 LOGN_MAX=14 LMAX=8 MAC_LANES=64
PARAMS_small     := LANES=16 AXI_DW=256 LOGN_MAX=13 LMAX=4 MAC_LANES=32
PARAMS_reduced   := LANES=16 AXI_DW=256 LOGN_MAX=12 LMAX=2 MAC_LANES=8 SPAD_DEPTH=12288 \
                    CMD_LPS=32 UOP_DEPTH=2 UOP_TRACK=2
KEYS_top         := LANES AXI_DW LOGN_MAX LMAX MAC_LANES SPAD_DEPTH CMD_LPS UOP_DEPTH UOP_TRACK
KEYS_regs        := LANES AXI_DW LOGN_MAX LMAX MAC_LANES SPAD_DEPTH
KEYS_cmd         := LANES AXI_DW LOGN_MAX LMAX MAC_LANES SPAD_DEPTH CMD_LPS UOP_DEPTH UOP_TRACK
KEYS_check       := LANES AXI_DW LOGN_MAX LMAX MAC_LANES
KEYS_dma         := LANES AXI_DW LOGN_MAX LMAX
KEYS_mmul        := LANES AXI_DW
KEYS_spad        := LANES SPAD_DEPTH
KEYS_ntt         := LANES LOGN_MAX
KEYS_auto        := LANES LOGN_MAX
KEYS_bconv       := LANES MAC_LANES LMAX
KEYS_sksc        := LANES MAC_LANES LMAX
KEYS_ksw         := LANES AXI_DW LMAX
# A key the build does not set keeps the RTL default (SPAD_DEPTH outside the
# reduced build).
param_value       = $(patsubst $(1)=%,%,$(filter $(1)=%,$(PARAMS_$(BUILD))))
export VERILOG_TOP_PARAMS = $(foreach k,$(KEYS_$(UNIT)),$(if $(call param_value,$(k)),$(k) $(call param_value,$(k))))

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# The base-conversion matrices of bxm_bconv and bxm_sksc (36 x 128 bits in
# the large build) feed every MAC lane in the same cycle, so they stay in
# flops and the limit is raised to their size for those two units only.
ifneq ($(filter $(UNIT),bconv sksc),)
export SYNTH_MEMORY_MAX_BITS = 4608
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Lane leaves of each unit. In layout they are placed as hard macros from
# their own runs, built first with make pnr UNIT=<leaf>.
LANE_MACROS_ntt   := ntt_bfly mulred
LANE_MACROS_mmul  := mmul_lane
LANE_MACROS_bconv := bconv_lane
LANE_MACROS_sksc  := bconv_lane mulred
LANE_MACROS_ksw   := ksw_lane
ifeq ($(LAYOUT),1)
LEAVES := $(LANE_MACROS_$(UNIT))
endif

# Lane datapaths
# Every lane of a unit is the same module, but the slang front end elaborates
# each instance on its own, which took Yosys past the machine's memory on the
# unit. The lane modules are synthesized once each as leaves, with no build
# parameter, and kept as black boxes in the units. Each unit is timed against
# the leaves' timing models, or with their netlists linked in (syn/sta.tcl).
# The Makefile passes the list of leaves in LEAVES and their folder in
# LEAF_HOME.
ifeq ($(filter $(UNIT),$(LEAVES)),)
export SYNTH_BLACKBOXES = $(addprefix bxm_,$(LEAVES))
export LEAF_DIRS        = $(foreach leaf,$(LEAVES),$(LEAF_HOME)/results/$(PLATFORM)/bxm_$(leaf)/base)
export LEAF_VIEW       ?= model
else
export LEAF_WRITE_VIEW  = 1
endif
export ADDER_MAP_FILE     =
export NUM_CORES         ?= 4

# ----------------------------------------------------------------------------
# Corners and macros
# ----------------------------------------------------------------------------
FAKERAMS := fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 \
            fakeram7_256x34 fakeram7_128x64 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
            fakeregfile_128x64 fakeregfile_64x64 \
            fakeregfile_32x46
export ADDITIONAL_LEFS    = $(foreach m,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY    = fake.*

# ----------------------------------------------------------------------------
# Floorplan, for runs past synthesis
# ----------------------------------------------------------------------------
export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.50
export MACRO_PLACE_HALO   = 2 2

# ----------------------------------------------------------------------------
# Layout, make pnr only
# ----------------------------------------------------------------------------
# The false path on rst in bxm.sdc covers synthesis, floorplan and placement,
# where the reset net is still one unbuffered net. From clock tree synthesis
# on it is buffered, so the hooks below drop the exception and rst is timed
# like any other input through routing and the final report.
ifeq ($(LAYOUT),1)
export PRE_CTS_TCL          = $(SYN_DIR)/reset_timed.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/reset_timed.tcl
export PRE_FINAL_REPORT_TCL = $(SYN_DIR)/reset_timed.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/layout_summary.tcl
endif

# Hierarchical layout
# A lane leaf is laid out as a block on the platform's block grid, with its
# ring, straps and supply pins on M4 and M5 and its signals kept at M5 and
# below, so the parent's M6 straps can pass over it and reach its pins. A
# parent that places leaves uses the platform's grid for blocks, which joins
# each macro's M5 pins from M6 through the macro halo.
BLOCK_LEAVES := $(sort $(LANE_MACROS_ntt) $(LANE_MACROS_mmul) $(LANE_MACROS_bconv) \
                  $(LANE_MACROS_sksc) $(LANE_MACROS_ksw))
ifeq ($(LAYOUT),1)
ifneq ($(filter $(UNIT),$(BLOCK_LEAVES)),)
export PDN_TCL            = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER  = M5
export CORE_UTILIZATION   = 35
else ifneq ($(LEAVES),)
export PDN_TCL            = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
# The grid for blocks draws its M5 and M6 ring outside the core, about
# 1.7 um wide, so the core is set 2 um inside the die.
export CORE_MARGIN        = 2
endif
endif

LEAF_LAYOUTS ?= $(REPO_DIR)/build/pnr
leaf_result   = $(LEAF_LAYOUTS)/full_$(1)/results/$(PLATFORM)/bxm_full_$(1)/base
ifneq ($(and $(filter 1,$(LAYOUT)),$(LEAVES)),)
export ADDITIONAL_LEFS += $(foreach leaf,$(LEAVES),$(call leaf_result,$(leaf))/bxm_$(leaf).lef)
export ADDITIONAL_GDS   = $(foreach leaf,$(LEAVES),$(call leaf_result,$(leaf))/6_final.gds)
export WC_LIB_FILES    += $(foreach leaf,$(LEAVES),$(call leaf_result,$(leaf))/bxm_$(leaf)_WC.lib)
export BC_LIB_FILES    += $(foreach leaf,$(LEAVES),$(call leaf_result,$(leaf))/bxm_$(leaf)_BC.lib)
endif
