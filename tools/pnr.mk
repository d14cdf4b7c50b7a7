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

# Units and slices laid out by make pnr, smallest first
PNR_UNITS     ?= timing

# -----------------------------------------------------------------------------
# One unit or slice
# -----------------------------------------------------------------------------

PNR_WORK       = $(PNR_DIR)/$(UNIT_TOP)
PNR_RESULTS    = $(PNR_WORK)/results/asap7/$(UNIT_TOP)/base
PNR_REPORTS    = $(PNR_WORK)/reports/asap7/$(UNIT_TOP)/base
PNR_NETLIST    = $(SYN_DIR)/unit/$(UNIT_TOP)/$(UNIT_TOP).v
EQ_DIR         = $(PNR_WORK)/eq

# The synthesized netlist and the SDC stand in for the flow's own synthesis.
# Naming both with -o keeps later calls from redoing every stage.
PNR_FLOW = cd $(PNR_WORK) && env -u MAKEFLAGS -u MAKELEVEL \
  $(MAKE) -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(PNR_CONFIG) \
    PNR_UNIT=$(UNIT_TOP) \
    PNR_NETLIST=$(PNR_NETLIST) \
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
verilog_design1_top: '$(UNIT_TOP)'
verilog_design2_top: '$(UNIT_TOP)'
liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(SYN_LIBS),'$(lib)'))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
budget_wall_s: $(EQ_WALL)
threads: $(PNR_CORES)
report_json: 'report.json'
log_file: 'eqcheck.log'
endef
export EQ_JOB

empty :=
space := $(empty) $(empty)
comma := ,

.PHONY: pnr pnr-unit pnr-netlist pnr-layout pnr-eq pnr-report

pnr-netlist:
	@test -n "$(UNIT)" || { echo "pnr: name a unit or slice, UNIT=timing"; exit 1; }
	@$(MAKE) --no-print-directory synth-unit UNIT=$(UNIT) UNIT_PARAMS="$(UNIT_PARAMS)" SYN_THREADS=$(PNR_CORES)

pnr-layout:
	@test -f $(PNR_NETLIST) || { echo "pnr $(UNIT_TOP): no netlist $(PNR_NETLIST)"; exit 1; }
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_RESULTS)
	@cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp $(ROOT)/$(SYN_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr $(UNIT_TOP): layout in $(PNR_WORK)"
	@$(PNR_FLOW) $(PNR_STAGE) > $(PNR_WORK)/flow.log 2>&1; rc=$$?; \
	  tail -n 5 $(PNR_WORK)/flow.log; \
	  if [ $$rc -ne 0 ]; then echo "pnr $(UNIT_TOP): layout FAILED"; exit 1; fi; \
	  cat $(PNR_REPORTS)/6_signoff.rpt

# eqcheck refuses inputs in its working folder, so they lie one below
pnr-eq:
	@test -f $(PNR_RESULTS)/6_final.v || { echo "pnr $(UNIT_TOP): no routed netlist"; exit 1; }
	@rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	@gatesyn ref --top $(UNIT_TOP) -D NNQ_BUILD=NNQ_CFG_LAYOUT $(addprefix -G ,$(UNIT_PARAMS)) \
	  -f $(SYN_FILELIST) -o $(EQ_DIR)/in/ref.v --findings $(EQ_DIR)/findings.txt \
	  > $(EQ_DIR)/ref.log 2>&1 || { echo "pnr $(UNIT_TOP): reference FAILED"; exit 1; }
	@cp $(PNR_RESULTS)/6_final.v $(EQ_DIR)/in/net.v
	@echo "$$EQ_JOB" > $(EQ_DIR)/job.yaml
	@echo "pnr $(UNIT_TOP): equivalence in $(EQ_DIR)"
	@cd $(EQ_DIR) && eqcheck --config job.yaml > run.log 2>&1; rc=$$?; \
	  echo "exit $$rc" > $(EQ_DIR)/exit.txt; tail -n 3 run.log; \
	  if [ $$rc -ne 0 ]; then echo "pnr $(UNIT_TOP): equivalence FAILED (exit $$rc)"; exit 1; fi

pnr-unit: pnr-netlist
	@$(MAKE) --no-print-directory pnr-layout UNIT=$(UNIT)
	@$(MAKE) --no-print-directory pnr-eq UNIT=$(UNIT)

# Units one at a time, each to its end, then the table of results
pnr:
	@rc=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || rc=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || rc=1; exit $$rc

pnr-report:
	@python3 scripts/pnr_report.py --dir $(PNR_DIR) $(PNR_UNITS)
