# =============================================================================
# synth.mk : synthesis targets
# =============================================================================

# -----------------------------------------------------------------------------
# Platform
# -----------------------------------------------------------------------------

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR  ?= $(PLATFORM_DIR)/lib/NLDM

# Slow corner, regular threshold voltage
SYN_LIBS     ?= $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Taken from the platform so that synthesis and layout bar the same cells
SYN_DONT_USE ?= $(shell sed -n 's/^export DONT_USE_CELLS *+\{0,1\}= *//p' $(PLATFORM_DIR)/config.mk)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

SYN_DIR      ?= $(BUILD_DIR)/syn
SYN_FILELIST ?= rtl/nnq.f
SYN_MACRO    ?= NNQ_BUILD
SYN_SDC      ?= syn/nnq.sdc
SYN_THREADS  ?= $(JOBS)
# 0 skips the list of worst paths, which is slow on a P = 48 build
SYN_PATHS    ?= 20
SYN_EFFORT   ?= high
SYN_OPTIONS  ?=

# Modules whose hierarchy is kept in a build of the whole block
SYN_UNITS    := nnq_reset_sync nnq_regs nnq_ingest nnq_butterfly nnq_error \
                nnq_tap_update nnq_supervisor nnq_carrier nnq_decision nnq_timing \
                nnq_snr_est nnq_prbs_check

# Repeated slices, built once in the full build
SYN_SLICES   := nnq_bf_slice nnq_grad_slice nnq_tap_filter nnq_ingest_lane

# Units that hold slices, built alone at P = 48 for the paths across the
# slice borders, and the slices of each
SYN_BORDER_UNITS      := ingest butterfly tap_update
SYN_SLICES_ingest     := nnq_ingest_lane
SYN_SLICES_butterfly  := nnq_bf_slice
SYN_SLICES_tap_update := nnq_grad_slice nnq_tap_filter

# The estimate leaves paths across the borders of modules built apart untimed
# above about 4 million cells and says so in this message
SYN_BORDER_UNKNOWN ?= paths across borders of modules is not known

# One unit or slice module, named with or without its prefix, at P = 4 or,
# with PNR_BLOCK=cdc, in the compensator's reduced build (N = 32)
PNR_BLOCK    ?= nnq
UNIT         ?=
UNIT_TOP      = $(if $(filter nnq_%,$(UNIT)),$(UNIT),nnq_$(UNIT))
UNIT_KEEP    ?= 0

ifeq ($(PNR_BLOCK),cdc)
SYN_FILELIST := rtl/cdc/cdc.f
SYN_MACRO    := NNQ_CDC_BUILD
UNIT_BUILD   := NNQ_CDC_CFG_REDUCED
UNIT_PARAMS  ?= CFG=nnq_cdc_pkg::NNQ_CDC_CFG_REDUCED
else
UNIT_BUILD   := NNQ_CFG_LAYOUT
UNIT_PARAMS  ?= CFG=nnq_pkg::NNQ_CFG_LAYOUT
endif

# Synthesis of one build: folder, top, build macro, top parameters, kept
# modules, least size of other kept modules, modules built once. The reset
# tree is not buffered yet, so the constraints leave its pins untimed.
SYN_RUN = mkdir -p $(SYN_DIR)/$(1) && \
  echo "synth $(1): log in $(SYN_DIR)/$(1)/synth.log" && \
  DESIGN_NAME=$(2) NNQ_RESET_UNBUFFERED=1 \
  gatesyn $(ROOT)/tools/synth.tcl \
    root     $(ROOT) \
    out      $(SYN_DIR)/$(1) \
    top      $(2) \
    build    $(3) \
    macro    $(SYN_MACRO) \
    params   "$(4)" \
    keep     "$(5)" \
    keep_size $(6) \
    once     "$(7)" \
    filelist $(SYN_FILELIST) \
    sdc      $(ROOT)/$(SYN_SDC) \
    libs     "$(SYN_LIBS)" \
    dont_use "$(SYN_DONT_USE)" \
    threads  $(SYN_THREADS) \
    paths    $(SYN_PATHS) \
    effort   $(SYN_EFFORT) \
    $(SYN_OPTIONS) \
    > $(SYN_DIR)/$(1)/synth.log 2>&1; rc=$$?; \
  grep -h 'FLOW-040\|ERROR' $(SYN_DIR)/$(1)/synth.log; \
  if [ $$rc -ne 0 ]; then echo "synth $(1): FAILED"; exit 1; fi; \
  cat $(SYN_DIR)/$(1)/units.txt $(SYN_DIR)/$(1)/results.txt $(SYN_DIR)/$(1)/worst_paths.txt

.PHONY: synth synth-default synth-layout synth-no16qam synth-noprbs synth-unit synth-borders \
        synth-cdc synth-cdc-reduced

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------

# Full builds of both blocks, several million cells, a long run outside CI
synth:
	@rc=0; \
	$(MAKE) --no-print-directory synth-default || rc=1; \
	$(MAKE) --no-print-directory synth-cdc || rc=1; \
	if [ $$rc -ne 0 ]; then echo "synth: FAILED"; else echo "synth: passed"; fi; exit $$rc

# The equalizer at P = 48
synth-default:
	@$(call SYN_RUN,default,nnq_top,NNQ_CFG_DEFAULT,,$(SYN_UNITS),0,$(SYN_SLICES))

synth-layout:
	@$(call SYN_RUN,layout,nnq_top,NNQ_CFG_LAYOUT,,$(SYN_UNITS),0)

# Reduced builds at P = 48, long runs like synth
synth-no16qam:
	@$(call SYN_RUN,no16qam,nnq_top,NNQ_CFG_NO16QAM,,$(SYN_UNITS),0,$(SYN_SLICES))

synth-noprbs:
	@$(call SYN_RUN,noprbs,nnq_top,NNQ_CFG_NOPRBS,,$(SYN_UNITS),0,$(SYN_SLICES))

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: name a module, UNIT=ingest"; exit 1; }
	@$(call SYN_RUN,unit/$(UNIT_TOP),$(UNIT_TOP),$(UNIT_BUILD),$(UNIT_PARAMS),,$(UNIT_KEEP))

# Each unit alone with its slices built once, one after the other. A run whose
# estimate does not time the border paths fails.
synth-borders:
	@for unit in $(SYN_BORDER_UNITS); do \
	  $(MAKE) --no-print-directory synth-border-$$unit || exit 1; \
	done

synth-border-%:
	@$(call SYN_RUN,borders/nnq_$*,nnq_$*,NNQ_CFG_DEFAULT,CFG=nnq_pkg::NNQ_CFG_DEFAULT,,0,$(SYN_SLICES_$*))
	@log=$(SYN_DIR)/borders/nnq_$*/synth.log; \
	  if ! grep -q 'FLOW-040' $$log; then \
	    echo "synth borders nnq_$*: no estimate in the log"; exit 1; fi; \
	  if grep -q '$(SYN_BORDER_UNKNOWN)' $$log; then \
	    echo "synth borders nnq_$*: paths across the slice borders are not timed"; exit 1; fi; \
	  echo "synth borders nnq_$*: paths across the slice borders are timed"

# -----------------------------------------------------------------------------
# CD compensator
# -----------------------------------------------------------------------------

CDC_SYN_UNITS := nnq_reset_sync nnq_cdc_regs nnq_cdc_framer nnq_cdc_fft nnq_cdc_engine \
                 nnq_cdc_bank nnq_cdc_mult nnq_cdc_monitor nnq_cdc_ifft nnq_cdc_output

synth-cdc synth-cdc-reduced: SYN_FILELIST := rtl/cdc/cdc.f
synth-cdc synth-cdc-reduced: SYN_MACRO := NNQ_CDC_BUILD

# Default build (N = 256), a long run outside CI
synth-cdc:
	@$(call SYN_RUN,cdc_default,nnq_cdc_top,NNQ_CDC_CFG_DEFAULT,,$(CDC_SYN_UNITS),0)

synth-cdc-reduced:
	@$(call SYN_RUN,cdc_reduced,nnq_cdc_top,NNQ_CDC_CFG_REDUCED,,$(CDC_SYN_UNITS),0)
