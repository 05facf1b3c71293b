# =============================================================================
# config.mk : layout of tks_regfile as a unit of tks_scu
# =============================================================================

export TKS_UNIT        = tks_regfile
export TKS_UNIT_PARAMS = SAMPLE_W 18 HAS_DIVERSE 1 HAS_CHAL_RESP 1 HAS_ENC1 1
export TKS_UNIT_UTIL   = 40

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
