# =============================================================================
# config.mk : layout settings of one unit or slice
# =============================================================================

# The module is chosen by PNR_UNIT, with or without its prefix, the name of
# the layout by PNR_NAME, and the netlist by PNR_NETLIST
PNR_ROOT     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PNR_UNIT     ?= timing
PNR_TOP      := $(if $(filter nnq_%,$(PNR_UNIT)),$(PNR_UNIT),nnq_$(PNR_UNIT))
PNR_NAME     ?= $(PNR_TOP)
PNR_NETLIST  ?= $(PNR_ROOT)/build/syn/unit/$(PNR_TOP)/$(PNR_TOP).v

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_TOP)
export DESIGN_NICKNAME     = $(PNR_NAME)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES       = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_ROOT)/syn/nnq.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

# A glue layout has a pin for every net between the unit's own cells and
# its slices, several thousand for the larger units, so its core is sized
# for the pins on its edges rather than for its cells. The supervisor's glue,
# the top-level glue of both blocks and the compensator's combine glue hold a
# few cells only, and their cores are kept wide enough for the power grid and
# the hold buffers of their outputs. So are the cores of the reset
# synchronizer's two flops.
GLUE_UTILIZATION_nnq_sup_taps_glue    = 35
GLUE_UTILIZATION_nnq_butterfly_glue   = 20
GLUE_UTILIZATION_nnq_tap_update_glue  = 18
GLUE_UTILIZATION_nnq_supervisor_glue  = 2
GLUE_UTILIZATION_nnq_top_glue         = 2
GLUE_UTILIZATION_nnq_cdc_mult_glue    = 25
GLUE_UTILIZATION_nnq_cdc_top_glue     = 2
GLUE_UTILIZATION_nnq_cdc_combine_glue = 2
GLUE_UTILIZATION_nnq_reset_sync       = 2
GLUE_UTILIZATION_nnq_cdc_reset_sync   = 2

# The compensator's output stage carries a pin for every bit of a time
# block, more than its cells' edges hold at the usual density
GLUE_UTILIZATION_nnq_cdc_output       = 35

export CORE_UTILIZATION       ?= $(or $(GLUE_UTILIZATION_$(PNR_NAME)),45)
export CORE_ASPECT_RATIO      ?= 1
export CORE_MARGIN            ?= 2
export PLACE_DENSITY_LB_ADDON ?= 0.10

# The gradient select, the supervisor's state machine, the compensator's
# transform stages, slices and output, and the glue layouts have
# more pins than every second track of their edges holds, so their pins take
# every track
ifneq ($(filter nnq_grad_select nnq_sup_fsm nnq_cdc_fft_s% nnq_cdc_ifft_s% nnq_cdc_split \
                nnq_cdc_combine_% nnq_cdc_mult_% nnq_cdc_output %_glue,$(PNR_NAME)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The pins of a glue layout meet the pins of its slices inside the unit, not
# the edge of the block, so they get no port buffers. The port budgets of the
# constraints still time them, and repair buffers a pin where it needs one.
ifneq ($(filter %_glue,$(PNR_NAME)),)
export DONT_BUFFER_PORTS = 1
endif

# -----------------------------------------------------------------------------
# Repair
# -----------------------------------------------------------------------------

# Setup is repaired on every late end, not on the worst few
export TNS_END_PERCENT     = 100
export SETUP_SLACK_MARGIN ?= 0
# Hold is repaired on the wires of global routing. The detailed routes of
# the padded port paths came out up to 20 ps faster at BC (nnq_tap_filter_zero,
# mirror_re_o), so repair keeps 25 ps in hand.
export HOLD_SLACK_MARGIN  ?= 25

# Hold repair after the clock tree may add buffers up to this share of the
# cells, above the default of the flow, for the wide buses at the ports
export HOLD_BUFFER_PERCENT ?= 100
export POST_CTS_TCL         = $(PNR_ROOT)/pnr/hold.tcl

# The platform's hold buffers, which its list of barred cells holds back,
# are let into that second repair where plain buffers run out of their share
# or take the layout past 40,000 cells
HOLD_BUFFER_CELLS_nnq_butterfly_glue  = HB*xp67_ASAP7_75t_R
HOLD_BUFFER_CELLS_nnq_sup_energy_band = HB*xp67_ASAP7_75t_R
HOLD_BUFFER_CELLS_nnq_sup_taps_glue   = HB*xp67_ASAP7_75t_R
HOLD_BUFFER_CELLS_nnq_cdc_fft_s1      = HB*xp67_ASAP7_75t_R
HOLD_BUFFER_CELLS_nnq_cdc_mult_glue   = HB*xp67_ASAP7_75t_R
HOLD_BUFFER_CELLS_nnq_cdc_fft_s2      = HB*xp67_ASAP7_75t_R
HOLD_BUFFER_CELLS_nnq_cdc_ifft_s1     = HB*xp67_ASAP7_75t_R
HOLD_BUFFER_CELLS_nnq_cdc_ifft_s2     = HB*xp67_ASAP7_75t_R
export HOLD_BUFFER_CELLS ?= $(HOLD_BUFFER_CELLS_$(PNR_NAME))

# The compensator's stages and glue, and the equalizer's top-level glue and
# reset synchronizer, pad nearly every output, more than one repair may
# insert, so their repair runs in rounds
ifneq ($(filter nnq_cdc_% nnq_top_glue nnq_reset_sync,$(PNR_NAME)),)
export HOLD_REPAIR_ROUNDS   = 4
endif

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/pnr/signoff.tcl
