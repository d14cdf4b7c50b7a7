# =============================================================================
# cdc_units.mk : compensator units and slices that are laid out
# =============================================================================

CDC_REDUCED := CFG=nnq_cdc_pkg::NNQ_CDC_CFG_REDUCED

# Whole units, smallest first, then the stages of both transforms
PNR_UNITS ?= cdc_regs cdc_engine cdc_framer cdc_bank cdc_output
PNR_UNITS += cdc_fft_s1 cdc_fft_s2 cdc_ifft_s1 cdc_ifft_s2 cdc_split \
             cdc_fft_s4 cdc_fft_s8 cdc_ifft_s4 cdc_ifft_s8 cdc_combine

# -----------------------------------------------------------------------------
# Transform stages
# -----------------------------------------------------------------------------

# The transforms have no logic of their own beside their stages, so their
# stages and the split and combine stages cover them. Stages are named by
# their butterfly span at N = 32.
PNR_MODULE_nnq_cdc_fft_s8  = nnq_cdc_fft_stage
PNR_PARAMS_nnq_cdc_fft_s8  = $(CDC_REDUCED) SPAN=8
PNR_MODULE_nnq_cdc_fft_s4  = nnq_cdc_fft_stage
PNR_PARAMS_nnq_cdc_fft_s4  = $(CDC_REDUCED) SPAN=4
PNR_MODULE_nnq_cdc_fft_s2  = nnq_cdc_fft_stage
PNR_PARAMS_nnq_cdc_fft_s2  = $(CDC_REDUCED) SPAN=2
PNR_MODULE_nnq_cdc_fft_s1  = nnq_cdc_fft_stage
PNR_PARAMS_nnq_cdc_fft_s1  = $(CDC_REDUCED) SPAN=1

PNR_MODULE_nnq_cdc_ifft_s1 = nnq_cdc_ifft_stage
PNR_PARAMS_nnq_cdc_ifft_s1 = $(CDC_REDUCED) SPAN=1
PNR_MODULE_nnq_cdc_ifft_s2 = nnq_cdc_ifft_stage
PNR_PARAMS_nnq_cdc_ifft_s2 = $(CDC_REDUCED) SPAN=2
PNR_MODULE_nnq_cdc_ifft_s4 = nnq_cdc_ifft_stage
PNR_PARAMS_nnq_cdc_ifft_s4 = $(CDC_REDUCED) SPAN=4
PNR_MODULE_nnq_cdc_ifft_s8 = nnq_cdc_ifft_stage
PNR_PARAMS_nnq_cdc_ifft_s8 = $(CDC_REDUCED) SPAN=8
