# =============================================================================
# config.mk : OpenROAD flow configuration for tks_foc on ASAP7
# =============================================================================

TKS_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
TKS_FILES   := $(shell $(TKS_ROOT)/scripts/filelist.py rtl/foc/tks_foc.f)
TKS_INCDIRS := $(shell $(TKS_ROOT)/scripts/filelist.py --incdirs rtl/foc/tks_foc.f)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM                = asap7
export DESIGN_NAME             = tks_foc
export DESIGN_NICKNAME         = tks_foc

export VERILOG_FILES           = $(addprefix $(TKS_ROOT)/,$(TKS_FILES))
export VERILOG_INCLUDE_DIRS    = $(addprefix $(TKS_ROOT)/,$(TKS_INCDIRS))
export VERILOG_DEFINES         = -D SYNTHESIS
export SDC_FILE                = $(TKS_ROOT)/syn/foc/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
export ADDER_MAP_FILE          =

# Every unit keeps its own module, so the cell count per unit can be read
# from the synthesis statistics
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
# Floorplan, placement and timing repair
# -----------------------------------------------------------------------------

export CORE_UTILIZATION        = 45
export PLACE_DENSITY           = 0.60
export SKIP_LAST_GASP          = 1

# Hold is repaired to 20 ps above zero, so that the detailed routes cannot
# take a short path below zero at BC
export HOLD_SLACK_MARGIN       = 20

export NUM_CORES               ?= 4
