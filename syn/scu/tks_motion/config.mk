# =============================================================================
# config.mk : layout of tks_motion as a unit of tks_scu
# =============================================================================

export TKS_UNIT        = tks_motion
export TKS_UNIT_PARAMS = SAMPLE_W 18 HAS_CH_B 1
export TKS_UNIT_UTIL   = 40

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
