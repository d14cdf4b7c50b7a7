# =============================================================================
# cdc_units.mk : compensator units and slices that are laid out
# =============================================================================

CDC_REDUCED := CFG=nnq_cdc_pkg::NNQ_CDC_CFG_REDUCED

# Whole units, smallest first, then the stages of both transforms
PNR_UNITS ?= cdc_regs cdc_engine cdc_framer cdc_bank cdc_output
PNR_UNITS += cdc_fft_s1 cdc_fft_s2 cdc_ifft_s1 cdc_ifft_s2 cdc_split \
             cdc_fft_s4 cdc_fft_s8 cdc_ifft_s4 cdc_ifft_s8

# Slices of the multiply and the monitor, then the own logic of each sliced
# unit and of the top level
PNR_UNITS += cdc_combine_low cdc_combine_high cdc_monitor_slice cdc_mult_slice
PNR_UNITS += cdc_combine_glue cdc_mult_glue cdc_monitor_glue cdc_reset_sync cdc_top_glue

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

# -----------------------------------------------------------------------------
# Slices and glue
# -----------------------------------------------------------------------------

# Lanes 0 to 7 and 8 to 15 of the combine, whose twiddles differ
PNR_MODULE_nnq_cdc_combine_low   = nnq_cdc_combine_slice
PNR_PARAMS_nnq_cdc_combine_low   = $(CDC_REDUCED) FIRST=0 LANES=8
PNR_MODULE_nnq_cdc_combine_high  = nnq_cdc_combine_slice
PNR_PARAMS_nnq_cdc_combine_high  = $(CDC_REDUCED) FIRST=8 LANES=8

# Synthesis merges each twiddle product and its rounding into one sum of
# shifted terms, and for some twiddles (lanes 5 to 7 and 9 to 11, each built
# alone) it does not prove that merge itself. The equivalence checker then
# has to, and on nnq_cdc_combine_low it ran past its budget, so both slices
# are built without such rewrites.
PNR_CHECKABLE_nnq_cdc_combine_low  = 1
PNR_CHECKABLE_nnq_cdc_combine_high = 1

# Half the lanes of the multiply, and four of the monitor's eight units. The
# two instances of each are alike, so one layout stands for both.
PNR_PARAMS_nnq_cdc_mult_slice    = $(CDC_REDUCED) LANES=8
PNR_PARAMS_nnq_cdc_monitor_slice = $(CDC_REDUCED) UNITS=4

# The combine keeps its tag, the multiply its take stage and tag, the
# monitor its settings, adder tree, squares and windows
PNR_MODULE_nnq_cdc_combine_glue  = nnq_cdc_combine
PNR_BOXES_nnq_cdc_combine_glue   = nnq_cdc_combine_slice

PNR_MODULE_nnq_cdc_mult_glue     = nnq_cdc_mult
PNR_BOXES_nnq_cdc_mult_glue      = nnq_cdc_mult_slice

PNR_MODULE_nnq_cdc_monitor_glue  = nnq_cdc_monitor
PNR_BOXES_nnq_cdc_monitor_glue   = nnq_cdc_monitor_slice

# The reset synchronizer is laid out alone, as in the equalizer, and the top
# glue keeps the ready flop. Units given types by the top level cannot be
# boxes and are kept as modules, with the stages and slices inside them as
# boxes.
PNR_MODULE_nnq_cdc_reset_sync    = nnq_reset_sync
PNR_PARAMS_nnq_cdc_reset_sync    =
PNR_MODULE_nnq_cdc_top_glue      = nnq_cdc_top
PNR_BOXES_nnq_cdc_top_glue       = nnq_reset_sync nnq_cdc_engine nnq_cdc_bank nnq_cdc_split \
                                   nnq_cdc_fft_stage nnq_cdc_mult_slice nnq_cdc_monitor_slice \
                                   nnq_cdc_ifft_stage nnq_cdc_combine_slice
PNR_KEEP_nnq_cdc_top_glue        = nnq_cdc_regs nnq_cdc_framer nnq_cdc_fft nnq_cdc_mult \
                                   nnq_cdc_monitor nnq_cdc_ifft nnq_cdc_output
