# =============================================================================
# units.mk : units and slices of the layout build that are laid out
# =============================================================================

# Whole units, then the slices of the larger units, smallest first
PNR_UNITS ?= timing decision prbs_check snr_est regs error \
             sup_quot_walk sup_quot_det sup_quot_corr nco skew_engine \
             sup_fsm sup_disp grad_select phase_vv sup_ratio sup_accum \
             rotator_phase rotator_freq ingest_lane freq_est_pol freq_est_fine \
             tap_filter_spike tap_filter_zero bf_slice sup_beat grad_slice_t7 grad_slice_t8

# Slices that the glue layouts leave, then the own logic of each sliced unit
PNR_UNITS += sup_energy_tap sup_energy_band sup_metrics
PNR_UNITS += sup_taps_glue butterfly_glue ingest_glue supervisor_glue \
             tap_update_glue freq_est_glue carrier_glue reset_sync top_glue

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
PNR_PARAMS_nnq_sup_metrics   =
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

# Dispersion counters of the supervisor, lift of the layout build (G = 4)
PNR_PARAMS_nnq_sup_disp      = LIFT=18

# Beat sums of the supervisor, whose squared width follows G (32 bits at
# G = 4, against the default of 33 for G = 8)
PNR_PARAMS_nnq_sup_accum     = CFG=nnq_pkg::NNQ_CFG_LAYOUT BEAT_QUAD_W=32

# Ratio and quotients of the supervisor at the layout build's widths
PNR_PARAMS_nnq_sup_ratio     = CORR_W=38 GAIN_W=14 NORM_W=26
PNR_MODULE_nnq_sup_quot_corr = nnq_sup_quot
PNR_PARAMS_nnq_sup_quot_corr = DIVIDEND_W=40 DIVISOR_W=32 STRICT=1
PNR_MODULE_nnq_sup_quot_det  = nnq_sup_quot
PNR_PARAMS_nnq_sup_quot_det  = DIVIDEND_W=40 DIVISOR_W=32 STRICT=0
PNR_MODULE_nnq_sup_quot_walk = nnq_sup_quot
PNR_PARAMS_nnq_sup_quot_walk = DIVIDEND_W=38 DIVISOR_W=30 STRICT=1
PNR_PARAMS_nnq_sup_fsm       = NORM_W=26 MOMENT_W=34

# -----------------------------------------------------------------------------
# Glue of the sliced units
# -----------------------------------------------------------------------------

# Squared tap magnitudes of the supervisor, raw taps and in-band taps
PNR_MODULE_nnq_sup_energy_tap  = nnq_sup_energy
PNR_PARAMS_nnq_sup_energy_tap  = COMP_W=10
PNR_MODULE_nnq_sup_energy_band = nnq_sup_energy
PNR_PARAMS_nnq_sup_energy_band = COMP_W=12

# Each glue layout holds the unit's own cells, with the modules named in
# PNR_BOXES as black boxes
PNR_MODULE_nnq_sup_taps_glue     = nnq_sup_taps
PNR_PARAMS_nnq_sup_taps_glue     =
PNR_BOXES_nnq_sup_taps_glue      = nnq_sup_energy nnq_sup_metrics

PNR_MODULE_nnq_butterfly_glue    = nnq_butterfly
PNR_BOXES_nnq_butterfly_glue     = nnq_bf_slice

PNR_MODULE_nnq_ingest_glue       = nnq_ingest
PNR_BOXES_nnq_ingest_glue        = nnq_ingest_lane nnq_skew_engine

PNR_MODULE_nnq_supervisor_glue   = nnq_supervisor
PNR_BOXES_nnq_supervisor_glue    = nnq_sup_beat nnq_sup_accum nnq_sup_taps nnq_sup_ratio \
                                   nnq_sup_quot nnq_sup_disp nnq_sup_fsm

# The tap bank's own logic goes with the tap update
PNR_MODULE_nnq_tap_update_glue   = nnq_tap_update
PNR_BOXES_nnq_tap_update_glue    = nnq_grad_select nnq_grad_slice nnq_tap_filter

# The frequency estimate's slices take one polarization each, and a third
# takes the sub-block term from dphi and the lag products. Its own logic holds
# the border registers of the sums, the accumulator and the CORDIC.
PNR_MODULE_nnq_freq_est_glue     = nnq_freq_est
PNR_BOXES_nnq_freq_est_glue      = nnq_freq_est_pol nnq_freq_est_fine

# The unwrap, the delay lines and the phase search's own registers go with
# the carrier
PNR_MODULE_nnq_carrier_glue      = nnq_carrier
PNR_BOXES_nnq_carrier_glue       = nnq_freq_est nnq_nco nnq_rotator nnq_phase_vv nnq_bps_cost \
                                   nnq_bps_search

# The ready flop. The reset synchronizer is laid out alone and is a box
# here, because the equivalence checker pairs no flop of the reference that
# drives clears inside the same proof. The units with type parameters cannot
# be boxes and are kept as modules of their own instead, with their own
# slices as boxes to keep the proof small.
PNR_PARAMS_nnq_reset_sync        =
PNR_MODULE_nnq_top_glue          = nnq_top
PNR_BOXES_nnq_top_glue           = nnq_reset_sync nnq_timing nnq_butterfly nnq_error \
                                   nnq_tap_update nnq_carrier nnq_snr_est nnq_prbs_check \
                                   nnq_supervisor nnq_ingest_lane nnq_skew_engine \
                                   nnq_regs_taps nnq_regs_counters
PNR_KEEP_nnq_top_glue            = nnq_regs nnq_ingest nnq_decision

# -----------------------------------------------------------------------------
# Phase search slices
# -----------------------------------------------------------------------------

# The 16QAM phase search at P = 4 is laid out as its four cost slices, one
# per group of four test phases, and the window search. Each group rotates
# by constants of its own, so each is a layout of its own.
PNR_UNITS += bps_search bps_cost_g0 bps_cost_g1 bps_cost_g2 bps_cost_g3

PNR_PARAMS_nnq_bps_search  = CFG=nnq_pkg::NNQ_CFG_LAYOUT LATENCY=20
PNR_MODULE_nnq_bps_cost_g0 = nnq_bps_cost
PNR_PARAMS_nnq_bps_cost_g0 = CFG=nnq_pkg::NNQ_CFG_LAYOUT FIRST=0 TESTS=4
PNR_MODULE_nnq_bps_cost_g1 = nnq_bps_cost
PNR_PARAMS_nnq_bps_cost_g1 = CFG=nnq_pkg::NNQ_CFG_LAYOUT FIRST=4 TESTS=4
PNR_MODULE_nnq_bps_cost_g2 = nnq_bps_cost
PNR_PARAMS_nnq_bps_cost_g2 = CFG=nnq_pkg::NNQ_CFG_LAYOUT FIRST=8 TESTS=4
PNR_MODULE_nnq_bps_cost_g3 = nnq_bps_cost
PNR_PARAMS_nnq_bps_cost_g3 = CFG=nnq_pkg::NNQ_CFG_LAYOUT FIRST=12 TESTS=4
