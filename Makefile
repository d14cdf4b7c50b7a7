# =============================================================================
# Makefile : lint, elaboration and tests of Nnewi-EQ
# =============================================================================

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD_DIR ?= $(ROOT)/build
JOBS      ?= $(shell nproc)
TIER      ?= ci

include $(ROOT)/tools/flow.mk
include $(ROOT)/tools/synth.mk
.DEFAULT_GOAL := all

# Named builds and the configuration each selects
BUILDS         := default layout no16qam noprbs
CFG_default    := NNQ_CFG_DEFAULT
CFG_layout     := NNQ_CFG_LAYOUT
CFG_no16qam    := NNQ_CFG_NO16QAM
CFG_noprbs     := NNQ_CFG_NOPRBS

VERILATOR_LINT := verilator --lint-only -Wall -Wno-fatal --error-limit 50 rtl/lint.vlt
SLANG_LINT     := slang --error-limit=50

.PHONY: all ci lint elab test model-test mutants coverage clean tools-check

all: ci

ci: lint elab test mutants

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	@echo "lint $*: verilator"
	@$(VERILATOR_LINT) --top-module nnq_top +define+NNQ_BUILD=$(CFG_$*) -f rtl/nnq.f \
	  > $(BUILD_DIR)/lint/verilator_$*.log 2>&1; rc=$$?; \
	  cat $(BUILD_DIR)/lint/verilator_$*.log; \
	  if [ $$rc -ne 0 ] || grep -q '^%\(Warning\|Error\)' $(BUILD_DIR)/lint/verilator_$*.log; then \
	    echo "lint $*: verilator FAILED"; exit 1; fi
	@echo "lint $*: slang"
	@$(SLANG_LINT) --top nnq_top -DNNQ_BUILD=$(CFG_$*) -f rtl/nnq.f \
	  > $(BUILD_DIR)/lint/slang_$*.log 2>&1; rc=$$?; \
	  cat $(BUILD_DIR)/lint/slang_$*.log; \
	  if [ $$rc -ne 0 ] || grep -q 'warning:\|error:' $(BUILD_DIR)/lint/slang_$*.log; then \
	    echo "lint $*: slang FAILED"; exit 1; fi

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab $*"
	@$(call ELAB_CMD,$(CFG_$*)) > $(BUILD_DIR)/elab/$*.log 2>&1; rc=$$?; \
	  tail -n 20 $(BUILD_DIR)/elab/$*.log; \
	  if [ $$rc -ne 0 ]; then echo "elab $*: FAILED"; exit 1; fi

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

test: model-test
	@python3 scripts/run_tests.py --sim "$(SIM_RUN)" --build $(BUILD_DIR)/test \
	  --jobs $(JOBS) --tier $(TIER) dv/testlist

model-test:
	@python3 -m pytest -q dv/model

# -----------------------------------------------------------------------------
# Coverage (lines and branches, the test list run under Verilator)
# -----------------------------------------------------------------------------

COVERAGE_DIR ?= $(BUILD_DIR)/verilator
COVERAGE_MIN ?= 90

coverage:
	@python3 scripts/run_tests.py --sim scripts/cocotb_verilator.sh --build $(COVERAGE_DIR) \
	  --jobs $(JOBS) --tier $(TIER) dv/testlist
	@python3 scripts/coverage_report.py --testlist dv/testlist --build $(COVERAGE_DIR) \
	  --tier $(TIER) --min $(COVERAGE_MIN) --merged $(COVERAGE_DIR)/merged.dat

# -----------------------------------------------------------------------------
# Mutants (deliberate test bugs, each applied to a copy of the repository)
# -----------------------------------------------------------------------------

mutants:
	@python3 scripts/mutants.py run --sim "$(SIM_RUN)" --jobs $(JOBS)

clean:
	rm -rf $(BUILD_DIR)
