# =============================================================================
# config.mk : OpenROAD flow configuration for tks_scu on ASAP7
# =============================================================================

TKS_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
TKS_FILES   := $(shell $(TKS_ROOT)/scripts/filelist.py rtl/scu/tks_scu.f)
TKS_INCDIRS := $(shell $(TKS_ROOT)/scripts/filelist.py --incdirs rtl/scu/tks_scu.f)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM                = asap7
export DESIGN_NAME             = tks_scu
export DESIGN_NICKNAME         = tks_scu

export VERILOG_FILES           = $(addprefix $(TKS_ROOT)/,$(TKS_FILES))
export VERILOG_INCLUDE_DIRS    = $(addprefix $(TKS_ROOT)/,$(TKS_INCDIRS))
export VERILOG_DEFINES         = -D SYNTHESIS
export SDC_FILE                = $(TKS_ROOT)/syn/scu/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
export ADDER_MAP_FILE          =

# Every unit keeps its own module, so the cell count per unit can be read
# from the synthesis statistics and a unit can be laid out on its own. Set
# SYNTH_HIERARCHICAL=0 on the command line for a flat netlist.
export SYNTH_HIERARCHICAL      ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 0

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER                  = WC
export CORNERS                 = WC BC
export WC_LIB_FILES            = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES            = $(BC_NLDM_LIB_FILES)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION        = 45
export PLACE_DENSITY           = 0.60
export SKIP_LAST_GASP          = 1

export NUM_CORES               ?= 4

export POST_PDN_TCL            = $(TKS_ROOT)/syn/scu/connect_kept.tcl
export PRE_CTS_TCL             = $(TKS_ROOT)/syn/scu/kept_lift.tcl
export POST_CTS_TCL            = $(TKS_ROOT)/syn/scu/kept_restore.tcl

# -----------------------------------------------------------------------------
# Unit runs
# -----------------------------------------------------------------------------

# A unit config sets TKS_UNIT, TKS_UNIT_PARAMS (the values that the default
# top passes) and TKS_UNIT_UTIL, then includes this file. The unit keeps off
# M6 and above, where the top runs its power stripes over the macro.
ifneq ($(TKS_UNIT),)
  export DESIGN_NAME           = $(TKS_UNIT)
  export DESIGN_NICKNAME       = tks_scu_$(TKS_UNIT)
  export SDC_FILE              = $(TKS_ROOT)/syn/scu/unit.sdc
  export VERILOG_TOP_PARAMS    = $(TKS_UNIT_PARAMS)
  export SYNTH_HIERARCHICAL    = 0
  export CORE_UTILIZATION      = $(TKS_UNIT_UTIL)
  export PDN_TCL               = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
  export MAX_ROUTING_LAYER     = M5
endif

# -----------------------------------------------------------------------------
# Units as macros
# -----------------------------------------------------------------------------

# The layout of the top places the large units as macros from their own runs
# (BLOCKS on the command line). The flow lists one typical model per unit,
# but each unit writes one model per corner, so each corner reads its own.
#
# The sources of the units are left out, so that the instances bind to the
# macro cells. A unit source read alongside fails in the slang blackbox
# pass, which cannot turn the real localparams of the CORDIC into bits.
ifneq ($(BLOCKS),)
  export VERILOG_FILES         = $(filter-out $(patsubst %,$(TKS_ROOT)/rtl/scu/%.sv,$(BLOCKS)), \
                                   $(addprefix $(TKS_ROOT)/,$(TKS_FILES)))
  export SYNTH_HIERARCHICAL    = 0
  export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) \
                                 $(foreach block,$(BLOCKS),$(WORK_HOME)/results/asap7/tks_scu_$(block)/base/$(block)_WC.lib)
  export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) \
                                 $(foreach block,$(BLOCKS),$(WORK_HOME)/results/asap7/tks_scu_$(block)/base/$(block)_BC.lib)
  export GDS_ALLOW_EMPTY       = fake.*
  export MACRO_PLACE_HALO      = 2 2
  export CORE_MARGIN           = 2
endif
