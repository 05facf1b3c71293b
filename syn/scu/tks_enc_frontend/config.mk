# =============================================================================
# config.mk : layout of tks_enc_frontend as a unit of tks_scu
# =============================================================================

export TKS_UNIT        = tks_enc_frontend
export TKS_UNIT_PARAMS = SAMPLE_W 18
export TKS_UNIT_UTIL   = 40

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
