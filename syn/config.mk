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
export BXM_SYN_DIR        = $(SYN_DIR)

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
# Layout blocks
# ----------------------------------------------------------------------------
# Blocks placed as hard macros in each parent, module names without bxm_.
# Each is laid out first by its own make pnr UNIT=<block>. The lane leaves
# have no build parameter and run at full size, every other block at the
# build of its unit, with the parameters its instances get there.
LAYOUT_LEAVES       := ntt_bfly mmul_lane bconv_lane ksw_lane mulred
LAYOUT_BLOCKS_mmul  := mmul_lane
LAYOUT_BLOCKS_ksw   := ksw_lane
LAYOUT_BLOCKS_cmd   := cmd_sb cmd_prog cmd_dispatch cmd_ctl cmd_fetch cmd_reject
LAYOUT_BLOCKS_dma   := dma_ingest dma_wr dma_pool
LAYOUT_BLOCKS_auto  := auto_sign auto_net

# The datapath units split along their own modules. bxm_ntt keeps its
# constants and batch buffer, bxm_bconv and bxm_sksc their program walk,
# input stage and working RAMs, and bxm_spad its pipeline and SECDED. One
# slice run serves every MAC lane, one table run both twiddle tables and one
# bank run all sixteen banks.
LAYOUT_BLOCKS_ntt         := ntt_table ntt_compute ntt_port
LAYOUT_BLOCKS_ntt_table   := mulred
LAYOUT_BLOCKS_ntt_compute := ntt_bfly mulred
LAYOUT_BLOCKS_bconv       := bconv_slice
LAYOUT_BLOCKS_bconv_slice := bconv_lane
LAYOUT_BLOCKS_sksc        := sksc_slice sksc_const
LAYOUT_BLOCKS_sksc_slice  := bconv_lane
LAYOUT_BLOCKS_sksc_const  := mulred
LAYOUT_BLOCKS_spad        := spad_arb ram_sp

LAYOUT_PARENTS    = $(patsubst LAYOUT_BLOCKS_%,%,$(filter LAYOUT_BLOCKS_%,$(.VARIABLES)))
LAYOUT_ALL_BLOCKS = $(sort $(foreach parent,$(LAYOUT_PARENTS),$(LAYOUT_BLOCKS_$(parent))))
block_parent      = $(firstword $(foreach parent,$(LAYOUT_PARENTS),$\
                      $(if $(filter $(1),$(LAYOUT_BLOCKS_$(parent))),$(parent))))
block_unit        = $(if $(call block_parent,$(1)),$(call block_unit,$(call block_parent,$(1))),$(1))

# A block that is not a leaf takes the parameters of its instances, read
# from its unit elaborated by slang at this build. Instances that differ
# stop the run, because one macro serves them all.
BLOCK_UNIT_PARAMS = $(foreach k,$(KEYS_$(1)),$(if $(call param_value,$(k)),$(k)=$(call param_value,$(k))))
ifneq ($(and $(filter 1,$(LAYOUT)),$(filter-out $(LAYOUT_LEAVES),$(filter $(UNIT),$(LAYOUT_ALL_BLOCKS)))),)
BLOCK_UNIT   := $(call block_unit,$(UNIT))
BLOCK_PARAMS := $(shell python3 $(SYN_DIR)/block_params.py bxm_$(BLOCK_UNIT) bxm_$(UNIT) \
                  $(call BLOCK_UNIT_PARAMS,$(BLOCK_UNIT)) -- -I$(VERILOG_INCLUDE_DIRS) -DSYNTHESIS \
                  --compat=vcs $(VERILOG_FILES))
ifneq ($(.SHELLSTATUS),0)
$(error no parameters for block $(UNIT) of bxm_$(BLOCK_UNIT))
endif
export VERILOG_TOP_PARAMS := $(BLOCK_PARAMS)
endif

# A submodule run that no list names would fall back to its RTL defaults
ifeq ($(LAYOUT),1)
ifeq ($(or $(KEYS_$(UNIT)),$(filter $(UNIT),$(LAYOUT_ALL_BLOCKS))),)
$(error $(UNIT) is neither a unit nor in a LAYOUT_BLOCKS list)
endif
LEAVES := $(LAYOUT_BLOCKS_$(UNIT))
endif

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# The base-conversion matrices of bxm_bconv and bxm_sksc (36 x 128 bits in
# the large build) feed every MAC lane in the same cycle, so they stay in
# flops and the limit is raised to their size for those two units only.
ifneq ($(filter $(if $(filter $(UNIT),$(LAYOUT_LEAVES)),,$(call block_unit,$(UNIT))),bconv sksc),)
export SYNTH_MEMORY_MAX_BITS = 4608
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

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
# like any other input through routing and the final report. The clock tree
# step also moves the port delays onto the flop of median clock arrival
# (syn/port_budget.tcl).
ifeq ($(LAYOUT),1)
export PRE_CTS_TCL          = $(SYN_DIR)/cts_budget.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/reset_timed.tcl
export PRE_FINAL_REPORT_TCL = $(SYN_DIR)/reset_timed.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/layout_summary.tcl
export MACRO_PLACEMENT_TCL  = $(SYN_DIR)/macro_single.tcl
endif

# The lanes of bxm_ksw grew with their input stage, and the macro placer
# then found no tiling for them at 75% packing (MPL-0003).
PARENT_PACKING_ksw := 0.70

# bxm_cmd_sb stopped in detailed routing with 784 router violations at
# 35%, so it is floorplanned looser.
BLOCK_UTILIZATION_cmd_sb := 25

# The 12 RAM macros of a scratchpad bank left channels too narrow for the
# clock buffers of clock tree synthesis (DPL-0036), so they are kept
# further apart on a looser floorplan.
BLOCK_UTILIZATION_ram_sp := 30
BLOCK_HALO_ram_sp        := 8 8

# Hierarchical layout
# A lane leaf is laid out on the platform's block grid, with its ring,
# straps and supply pins on M4 and M5 and its signals kept at M5 and below,
# so the parent's M6 straps can pass over it and reach its pins. Other
# blocks and every parent use syn/pdn.tcl, which joins each macro (RAMs
# included) from the strap layer above its supply pins. Its top strap
# layer, which also holds the run's supply pins, is M5 for a block, M6 for
# a block that places blocks, and one layer above its blocks' pins for a
# parent. A block routes no signal above that layer. A block with more
# pins than its die edges hold at that utilization gets a larger die.
PLACES_NESTED = $(strip $(foreach block,$(LEAVES),$(LAYOUT_BLOCKS_$(block))))
ifeq ($(LAYOUT),1)
ifneq ($(filter $(UNIT),$(LAYOUT_LEAVES)),)
export PDN_TCL            = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER  = M5
export CORE_UTILIZATION   = 35
else ifneq ($(filter $(UNIT),$(LAYOUT_ALL_BLOCKS)),)
export PDN_TCL            = $(SYN_DIR)/pdn.tcl
export PDN_TOP_LAYER      = $(if $(LEAVES),M6,M5)
export MAX_ROUTING_LAYER  = $(PDN_TOP_LAYER)
# The M5/M6 ring of a block that places blocks sits outside its core, as a
# parent's does.
ifneq ($(LEAVES),)
export CORE_MARGIN        = 2
endif
export CORE_UTILIZATION   = $(or $(BLOCK_UTILIZATION_$(UNIT)),35)
export MACRO_PLACE_HALO   = $(or $(BLOCK_HALO_$(UNIT)),2 2)
export PRE_FLOORPLAN_TCL  = $(SYN_DIR)/block_floorplan.tcl
export BLOCK_PIN_LAYERS   = $(IO_PLACER_H) $(IO_PLACER_V)
else ifneq ($(LEAVES),)
export PDN_TCL            = $(SYN_DIR)/pdn.tcl
export PDN_TOP_LAYER      = $(if $(PLACES_NESTED),M7,M6)
# The die of a parent is sized from its macros with their halos at 75%
# packing and its own cells at 50% (syn/parent_floorplan.tcl). At a flat
# 40% the bxm_mmul die was 633 um on a side, while its 16 lane macros with
# their halos fill a square of about 470 um.
export PRE_FLOORPLAN_TCL       = $(SYN_DIR)/parent_floorplan.tcl
export PARENT_MACRO_PACKING    = $(or $(PARENT_PACKING_$(UNIT)),0.75)
export PARENT_CELL_UTILIZATION = 0.50
# A parent's ring on its two top layers sits outside the core, about
# 1.7 um wide, so the core is set 2 um inside the die.
export CORE_MARGIN        = 2
# Blocks are kept 20 um apart, because the 4 um channels that the flat
# setting leaves lose their rows to the macro grid halo and trap the cells
# placed in them (DPL-0036).
export MACRO_PLACE_HALO   = 10 10
# The clock tree of a parent runs from the middle of its bottom edge. Clock
# tree synthesis builds one tree for the block and RAM macros and one for
# the parent's flops, and pulls each block's clock pin ahead by the
# insertion delay in its Liberty model (min_clock_tree_path and
# max_clock_tree_path), so the flops inside a block are clocked with the
# parent's own (Brixham-FHE Implementation, section 3.3). Clock wires are
# estimated on the layers they are routed on (syn/parasitics.tcl).
export PRE_IO_PLACEMENT_TCL  = $(SYN_DIR)/clock_pin.tcl
export CTS_ARGS              = -sink_clustering_enable -repair_clock_nets
export LAYER_PARASITICS_FILE = $(SYN_DIR)/parasitics.tcl
export CLOCK_RC_LAYER        = M5
endif
endif

# Block views come from the block runs in BLOCK_LAYOUTS
BLOCK_LAYOUTS ?= $(REPO_DIR)/build/pnr
block_size     = $(if $(filter $(1),$(LAYOUT_LEAVES)),full,$(BUILD))
block_result   = $(BLOCK_LAYOUTS)/$(call block_size,$(1))_$(1)/results/$(PLATFORM)/bxm_$(call block_size,$(1))_$(1)/base
ifneq ($(and $(filter 1,$(LAYOUT)),$(LEAVES)),)
export ADDITIONAL_LEFS += $(foreach block,$(LEAVES),$(call block_result,$(block))/bxm_$(block).lef)
export ADDITIONAL_GDS   = $(foreach block,$(LEAVES),$(call block_result,$(block))/6_final.gds)
export WC_LIB_FILES    += $(foreach block,$(LEAVES),$(call block_result,$(block))/bxm_$(block)_WC.lib)
export BC_LIB_FILES    += $(foreach block,$(LEAVES),$(call block_result,$(block))/bxm_$(block)_BC.lib)
endif
