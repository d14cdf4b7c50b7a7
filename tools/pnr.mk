# =============================================================================
# pnr.mk : layout and equivalence of units and slices
# =============================================================================

# -----------------------------------------------------------------------------
# Tools
# -----------------------------------------------------------------------------

PNR_EXE       ?= $(shell command -v laypnr)
PNR_CORES     ?= 3
PNR_DIR       ?= $(BUILD_DIR)/pnr
PNR_CONFIG    ?= $(ROOT)/pnr/config.mk
PNR_STAGE     ?= finish
EQ_WALL       ?= 3600

# Units and slices laid out by make pnr, with their parameters. PNR_BLOCK=cdc
# (synth.mk) takes the compensator's list, its reduced build and its netlist
# tests instead of the equalizer's.
PNR_UNITS_FILE := $(if $(filter cdc,$(PNR_BLOCK)),cdc_units.mk,units.mk)
include $(ROOT)/pnr/$(PNR_UNITS_FILE)

# -----------------------------------------------------------------------------
# One unit or slice
# -----------------------------------------------------------------------------

# A layout is named by its unit or slice, or by a variant of pnr/units.mk
# that gives a module other parameters
PNR_NAME       = $(UNIT_TOP)
PNR_MODULE     = $(or $(PNR_MODULE_$(PNR_NAME)),$(PNR_NAME))
PNR_PARAMS     = $(if $(filter undefined,$(origin PNR_PARAMS_$(PNR_NAME))),$(UNIT_PARAMS),$(PNR_PARAMS_$(PNR_NAME)))
PNR_SYN_DIR    = $(if $(PNR_MODULE_$(PNR_NAME)),$(SYN_DIR)/variant/$(PNR_NAME),$(SYN_DIR))
PNR_NETLIST    = $(PNR_SYN_DIR)/unit/$(PNR_MODULE)/$(PNR_MODULE).v
PNR_STAGES     = $(PNR_SYN_DIR)/unit/$(PNR_MODULE)/stages

# A glue layout holds a unit's own cells. The unit is synthesized with the
# modules of PNR_BOXES_name as black boxes, and hollow.py cuts the boxes out
# of the netlist into a module of the layout's name and keeps a map of the
# cut for the equivalence check. Modules of PNR_KEEP_name cannot be boxes
# (type parameters), so they are synthesized in place, stand beside the boxes
# in the cut and go to the proof as synthesized.
PNR_BOXES      = $(strip $(PNR_BOXES_$(PNR_NAME)))
PNR_KEEP       = $(strip $(PNR_KEEP_$(PNR_NAME)))
PNR_CHECKABLE  = $(strip $(PNR_CHECKABLE_$(PNR_NAME)))
PNR_GLUE_DIR   = $(PNR_SYN_DIR)/glue
PNR_LAYOUT_TOP = $(if $(PNR_BOXES),$(PNR_NAME),$(PNR_MODULE))
PNR_LAYOUT_NET = $(if $(PNR_BOXES),$(PNR_GLUE_DIR)/glue.v,$(PNR_NETLIST))
PNR_BOX_WORD   = $(subst $(space),$(comma),$(PNR_BOXES))
# A unit whose own logic is only the wiring between its boxes has a glue of
# no cells, which is not laid out. Its proof takes the wrapper alone.
PNR_GLUE_EMPTY = $(if $(PNR_BOXES),$(filter 0,$(shell python3 -c 'import json, sys; \
                   print(json.load(open(sys.argv[1])).get("cells", 1))' $(PNR_GLUE_DIR)/map.json 2>/dev/null)))
REF_BOXES      = $(if $(PNR_BOXES),$(addprefix --blackbox ,$(PNR_BOXES)) --boxes-by-parameters)
REF_RUN        = gatesyn ref --top $(PNR_MODULE) -D $(SYN_MACRO)=$(UNIT_BUILD) $(addprefix -G ,$(PNR_PARAMS)) \
                   $(REF_BOXES) -f $(SYN_FILELIST)
PNR_WORK       = $(PNR_DIR)/$(PNR_NAME)
PNR_RESULTS    = $(PNR_WORK)/results/asap7/$(PNR_NAME)/base
PNR_REPORTS    = $(PNR_WORK)/reports/asap7/$(PNR_NAME)/base
EQ_DIR         = $(PNR_WORK)/eq

# The synthesized netlist and the SDC stand in for the flow's own synthesis.
# Naming both with -o keeps later calls from redoing every stage.
PNR_FLOW = cd $(PNR_WORK) && env -u MAKEFLAGS -u MAKELEVEL \
  $(MAKE) -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(PNR_CONFIG) \
    PNR_UNIT=$(PNR_LAYOUT_TOP) \
    PNR_NAME=$(PNR_NAME) \
    PNR_NETLIST=$(PNR_LAYOUT_NET) \
    WORK_HOME=$(PNR_WORK) \
    OPENROAD_EXE=$(PNR_EXE) \
    NUM_CORES=$(PNR_CORES) \
    -o $(PNR_RESULTS)/1_2_yosys.v \
    -o $(PNR_RESULTS)/1_2_yosys.sdc

# Reference of the RTL and job of the equivalence check
define EQ_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$(PNR_MODULE)'
verilog_design2_top: '$(PNR_MODULE)'
liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(SYN_LIBS),'$(lib)'))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
budget_wall_s: $(EQ_WALL)
threads: $(PNR_CORES)
report_json: 'report.json'
log_file: 'eqcheck.log'
$(if $(wildcard $(PNR_STAGES)),hints: ['$(PNR_STAGES)'])
endef
export EQ_JOB

empty :=
space := $(empty) $(empty)
comma := ,

.PHONY: pnr pnr-block pnr-units pnr-unit pnr-netlist pnr-layout pnr-layout-none pnr-layout-flow \
        pnr-eq pnr-retime pnr-report

pnr-netlist:
	@test -n "$(UNIT)" || { echo "pnr: name a unit or slice, UNIT=timing"; exit 1; }
	@$(MAKE) --no-print-directory synth-unit UNIT=$(PNR_MODULE) UNIT_PARAMS="$(PNR_PARAMS)" \
	  SYN_DIR=$(PNR_SYN_DIR) SYN_THREADS=$(PNR_CORES) \
	  SYN_OPTIONS="stages $(PNR_STAGES)$(if $(PNR_BOXES), blackbox $(PNR_BOX_WORD))$(if $(PNR_KEEP), keep_ports $(subst $(space),$(comma),$(PNR_KEEP)))$(if $(PNR_PERIOD_SHARE), aim $(PNR_PERIOD_SHARE))$(if $(PNR_CHECKABLE), checkable 1)"
ifneq ($(PNR_BOXES),)
	@rm -rf $(PNR_GLUE_DIR) && mkdir -p $(PNR_GLUE_DIR)
	@$(REF_RUN) -o $(PNR_GLUE_DIR)/ref.v > $(PNR_GLUE_DIR)/ref.log 2>&1 \
	  || { echo "pnr $(PNR_NAME): boxes FAILED"; exit 1; }
	@python3 scripts/hollow.py cut --netlist $(PNR_NETLIST) --boxes $(PNR_GLUE_DIR)/ref.v.boxes \
	  --top $(PNR_MODULE) --glue $(PNR_NAME) --glue-out $(PNR_GLUE_DIR)/glue.v --map $(PNR_GLUE_DIR)/map.json \
	  $(if $(PNR_KEEP),--kept-out $(PNR_GLUE_DIR)/kept.v)
endif

pnr-layout: $(if $(PNR_GLUE_EMPTY),pnr-layout-none,pnr-layout-flow)

pnr-layout-none:
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)
	@echo "pnr $(PNR_NAME): the glue holds no cells, nothing to lay out"

pnr-layout-flow:
	@test -f $(PNR_LAYOUT_NET) || { echo "pnr $(PNR_NAME): no netlist $(PNR_LAYOUT_NET)"; exit 1; }
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_RESULTS)
	@cp $(PNR_LAYOUT_NET) $(PNR_RESULTS)/1_2_yosys.v
	@cp $(ROOT)/$(SYN_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr $(PNR_NAME): layout in $(PNR_WORK)"
	@$(PNR_FLOW) $(PNR_STAGE) > $(PNR_WORK)/flow.log 2>&1; rc=$$?; \
	  tail -n 5 $(PNR_WORK)/flow.log; \
	  if [ $$rc -ne 0 ]; then echo "pnr $(PNR_NAME): layout FAILED"; exit 1; fi; \
	  cat $(PNR_REPORTS)/6_signoff.rpt

# eqcheck refuses inputs in its working folder, so they lie one below. A glue
# layout is checked inside a wrapper that fill writes from the map of the cut,
# with the unit's name and ports, so a wrong map fails the proof.
pnr-eq:
	@test -n "$(PNR_GLUE_EMPTY)" || test -f $(PNR_RESULTS)/6_final.v || { echo "pnr $(PNR_NAME): no routed netlist"; exit 1; }
	@rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	@$(REF_RUN) -o $(EQ_DIR)/in/ref.v --findings $(EQ_DIR)/findings.txt \
	  > $(EQ_DIR)/ref.log 2>&1 || { echo "pnr $(PNR_NAME): reference FAILED"; exit 1; }
ifneq ($(PNR_BOXES),)
	@cp $(PNR_GLUE_DIR)/map.json $(EQ_DIR)/map.json
	@python3 scripts/hollow.py fill --map $(EQ_DIR)/map.json --out $(EQ_DIR)/wrapper.v
	@cat $(EQ_DIR)/wrapper.v $(if $(PNR_KEEP),$(PNR_GLUE_DIR)/kept.v) $(if $(PNR_GLUE_EMPTY),,$(PNR_RESULTS)/6_final.v) \
	  > $(EQ_DIR)/in/net.v
else
	@cp $(PNR_RESULTS)/6_final.v $(EQ_DIR)/in/net.v
endif
	@echo "$$EQ_JOB" > $(EQ_DIR)/job.yaml
	@grep -q '^ *input clk;' $(EQ_DIR)/in/ref.v || sed -i '/^clock:/d' $(EQ_DIR)/job.yaml
	@echo "pnr $(PNR_NAME): equivalence in $(EQ_DIR)"
	@cd $(EQ_DIR) && eqcheck --config job.yaml > run.log 2>&1; rc=$$?; \
	  echo "exit $$rc" > $(EQ_DIR)/exit.txt; tail -n 3 run.log; \
	  if [ $$rc -ne 0 ]; then echo "pnr $(PNR_NAME): equivalence FAILED (exit $$rc)"; exit 1; fi

# Sign-off timing of a routed layout again, under RETIME_SDC (the present
# constraints by default), at every corner, on the routed design and its
# extracted parasitics, without placing or routing. The figures and reports
# of pnr/signoff.tcl are written anew, and the layout's own figures are kept
# once as 6_signoff.layout.rpt.
RETIME_SDC ?= $(ROOT)/$(SYN_SDC)

pnr-retime:
	@test -n "$(UNIT)" || { echo "pnr: name a unit or slice, UNIT=timing"; exit 1; }
	@for name in 6_final.odb 6_final.spef; do \
	  test -f $(PNR_RESULTS)/$$name || { echo "pnr $(PNR_NAME): no $(PNR_RESULTS)/$$name"; exit 1; }; \
	done
	@test -f $(PNR_REPORTS)/6_signoff.layout.rpt || cp $(PNR_REPORTS)/6_signoff.rpt $(PNR_REPORTS)/6_signoff.layout.rpt
	@rm -f $(PNR_REPORTS)/6_signoff.rpt
	@cp $(RETIME_SDC) $(PNR_RESULTS)/6_retime.sdc
	@echo "pnr $(PNR_NAME): retiming in $(PNR_WORK) under $(RETIME_SDC)"
	@$(PNR_FLOW) PNR_NETLIST=$(PNR_RESULTS)/1_2_yosys.v run RUN_SCRIPT=$(ROOT)/pnr/retime.tcl \
	  RUN_LOG_NAME_STEM=6_retime > $(PNR_WORK)/retime.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || [ ! -f $(PNR_REPORTS)/6_signoff.rpt ]; then \
	    tail -n 5 $(PNR_WORK)/retime.log; echo "pnr $(PNR_NAME): retiming FAILED"; exit 1; fi; \
	  cat $(PNR_REPORTS)/6_signoff.rpt

# The results of an earlier run go first, so that a unit that fails this time
# is missing from the table instead of standing on old figures
pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr: name a unit or slice, UNIT=timing"; exit 1; }
	@rm -rf $(PNR_WORK)
	@$(MAKE) --no-print-directory pnr-netlist UNIT=$(UNIT)
	@$(MAKE) --no-print-directory pnr-layout UNIT=$(UNIT)
	@$(MAKE) --no-print-directory pnr-eq UNIT=$(UNIT)

# Units run side by side, PNR_CORES threads each, as many as the CPUs hold.
# Each unit writes its own log, and the table fails on any unit that did not
# finish with every figure in its limit.
PNR_JOBS ?= $(shell jobs=$$(( $(JOBS) / $(PNR_CORES) )); [ $$jobs -ge 1 ] || jobs=1; echo $$jobs)

pnr-units: $(addprefix pnr-one-,$(PNR_UNITS))

pnr-one-%:
	@mkdir -p $(PNR_DIR)
	@echo "pnr $*: started, log $(PNR_DIR)/$*.log"
	@$(MAKE) --no-print-directory pnr-unit UNIT=$* > $(PNR_DIR)/$*.log 2>&1 \
	  && echo "pnr $*: passed" || echo "pnr $*: FAILED"

# One block: every unit and slice, a new netlist of its layout build for the
# netlist tests, and the table of results
pnr-block:
	@rc=0; \
	$(MAKE) --no-print-directory -j $(PNR_JOBS) pnr-units || rc=1; \
	$(MAKE) --no-print-directory $(GATE_SYNTH) || rc=1; \
	$(MAKE) --no-print-directory pnr-gate || rc=1; \
	$(MAKE) --no-print-directory pnr-report || rc=1; exit $$rc

# Both blocks, the equalizer first
pnr:
	@rc=0; \
	$(MAKE) --no-print-directory pnr-block || rc=1; \
	$(MAKE) --no-print-directory pnr-block PNR_BLOCK=cdc || rc=1; \
	if [ $$rc -ne 0 ]; then echo "pnr: FAILED"; else echo "pnr: passed"; fi; exit $$rc

pnr-report:
	@python3 scripts/pnr_report.py --dir $(PNR_DIR) --gate $(GATE_DIR) --gate-tests $(GATE_TESTS) \
	  --out $(PNR_DIR)/$(PNR_REPORT_NAME) $(PNR_UNITS)

# -----------------------------------------------------------------------------
# Netlist of the whole layout build in the simulator
# -----------------------------------------------------------------------------

ifeq ($(PNR_BLOCK),cdc)
GATE_NETLIST  ?= $(SYN_DIR)/cdc_reduced/nnq_cdc_top.v
GATE_DIR      ?= $(BUILD_DIR)/cdc-gate
GATE_SYNTH    := synth-cdc-reduced
GATE_TESTLIST := dv/cdc/gate/testlist
GATE_TESTS    := cdc_gate_reset_x,cdc_gate_stream_n32
PNR_REPORT_NAME := cdc_results.md
else
GATE_NETLIST  ?= $(SYN_DIR)/layout/nnq_top.v
GATE_DIR      ?= $(BUILD_DIR)/gate
GATE_SYNTH    := synth-layout
GATE_TESTLIST := dv/gate/testlist
GATE_TESTS    := gate_reset_x,gate_model_p4
PNR_REPORT_NAME := results.md
endif

# One simulation of the layout build's netlist takes up to 19 GB, so the
# tests run one at a time
GATE_JOBS     ?= 1

.PHONY: pnr-gate

# A reset from an unknown state and one top-level test, on the cell models
pnr-gate:
	@test -f $(GATE_NETLIST) || $(MAKE) --no-print-directory $(GATE_SYNTH)
	@NNQ_GATE_NETLIST=$(GATE_NETLIST) python3 scripts/run_tests.py --sim "$(SIM_RUN)" \
	  --build $(GATE_DIR) --jobs $(GATE_JOBS) --tier long --timeout 14400 $(GATE_TESTLIST)

# -----------------------------------------------------------------------------
# CD compensator
# -----------------------------------------------------------------------------

.PHONY: cdc-pnr cdc-pnr-unit cdc-pnr-layout cdc-pnr-eq cdc-pnr-retime cdc-pnr-gate cdc-pnr-report

# The same targets on the reduced build (N = 32) and pnr/cdc_units.mk. The
# compensator's make pnr is its block alone.
cdc-pnr:
	@$(MAKE) --no-print-directory pnr-block PNR_BLOCK=cdc

cdc-pnr-unit cdc-pnr-layout cdc-pnr-eq cdc-pnr-retime cdc-pnr-gate cdc-pnr-report:
	@$(MAKE) --no-print-directory $(patsubst cdc-%,%,$@) PNR_BLOCK=cdc
