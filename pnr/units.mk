# =============================================================================
# units.mk : units and slices of the layout build that are laid out
# =============================================================================

# Whole units, then the slices of the larger units, smallest first
PNR_UNITS ?= timing decision prbs_check snr_est regs error \
             skew_engine nco grad_select sup_accum phase_vv rotator_phase \
             rotator_freq ingest_lane freq_est tap_filter_zero tap_filter_spike \
             bf_slice sup_beat grad_slice_t7 grad_slice_t8

# -----------------------------------------------------------------------------
# Slices with parameters of their own
# -----------------------------------------------------------------------------

# One output symbol of one polarization
PNR_PARAMS_nnq_bf_slice      = SYMS=1

# Gradients of taps 8 to 14 and 0 to 7 of one filter. The pad of one
# stage is that of the tap update at the layout size.
PNR_MODULE_nnq_grad_slice_t7 = nnq_grad_slice
PNR_PARAMS_nnq_grad_slice_t7 = CFG=nnq_pkg::NNQ_CFG_LAYOUT TAPS=7 PAD=1
PNR_MODULE_nnq_grad_slice_t8 = nnq_grad_slice
PNR_PARAMS_nnq_grad_slice_t8 = CFG=nnq_pkg::NNQ_CFG_LAYOUT TAPS=8 PAD=1

# Modules without parameters
PNR_PARAMS_nnq_sup_taps      =
PNR_PARAMS_nnq_skew_engine   =

# Carrier recovery at P = 4 with sub-blocks of 4 symbols: the phase
# estimates of one polarization, and the frequency and phase rotators
PNR_PARAMS_nnq_phase_vv      = CFG=nnq_pkg::NNQ_CFG_LAYOUT LATENCY=20
PNR_PARAMS_nnq_phase_bps     = CFG=nnq_pkg::NNQ_CFG_LAYOUT LATENCY=20
PNR_MODULE_nnq_rotator_freq  = nnq_rotator
PNR_PARAMS_nnq_rotator_freq  = NUM_PHASES=4 GROUP=2
PNR_MODULE_nnq_rotator_phase = nnq_rotator
PNR_PARAMS_nnq_rotator_phase = NUM_PHASES=2 GROUP=4

# Tap filters of the bank: wxx and wyy start as the center spike
PNR_MODULE_nnq_tap_filter_spike = nnq_tap_filter
PNR_PARAMS_nnq_tap_filter_spike = CFG=nnq_pkg::NNQ_CFG_LAYOUT SPIKE=1
PNR_MODULE_nnq_tap_filter_zero  = nnq_tap_filter
PNR_PARAMS_nnq_tap_filter_zero  = CFG=nnq_pkg::NNQ_CFG_LAYOUT SPIKE=0
