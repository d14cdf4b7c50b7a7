# =============================================================================
# Makefile : lint, elaboration and tests of Nnewi-EQ
# =============================================================================

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD_DIR ?= $(ROOT)/build
JOBS      ?= $(shell sh $(ROOT)/scripts/cpus.sh)
TIER      ?= ci
TESTLIST  ?= dv/testlist
TEST_DIR  ?= $(BUILD_DIR)/test

include $(ROOT)/tools/flow.mk
include $(ROOT)/tools/synth.mk
include $(ROOT)/tools/pnr.mk
.DEFAULT_GOAL := all

# Named builds and the configuration each selects
BUILDS         := default layout no16qam noprbs
CFG_default    := NNQ_CFG_DEFAULT
CFG_layout     := NNQ_CFG_LAYOUT
CFG_no16qam    := NNQ_CFG_NO16QAM
CFG_noprbs     := NNQ_CFG_NOPRBS

VERILATOR_LINT := verilator --lint-only -Wall -Wno-fatal --error-limit 50 rtl/lint.vlt
SLANG_LINT     := slang --error-limit=50

.PHONY: all ci lint elab lint-elab test model-test mutants coverage formal formal-cover clean tools-check

all: ci

# -----------------------------------------------------------------------------
# CI
# -----------------------------------------------------------------------------

# The steps of make ci, in order. A block adds its own targets with
# CI_STEPS += and a time-out for each.
CI_STEPS := lint-elab test coverage formal mutants

# Time-outs in seconds, at least three times a step's time on two CPUs
TIMEOUT_lint-elab := 1200
TIMEOUT_test      := 3600
TIMEOUT_coverage  := 2400
TIMEOUT_formal    := 1800
TIMEOUT_mutants   := 2400

# A step that hangs fails the run with its name instead of being cut off.
# CI_DEADLINE (seconds since the epoch, set by .ci/run) shortens a step's
# time-out to the time left, so a late hang is also reported by name. The
# steps run in turn and the run fails at the end if any of them failed. Each
# step has a session of its own, so a time-out also ends the processes that a
# step's own time-outs had put in groups of their own.
#
# The mutant runner takes its runs without a fault from make test
ci: export MUTANT_BASELINE = $(TEST_DIR)
ci:
	@mkdir -p $(BUILD_DIR); rm -f $(BUILD_DIR)/ci_failed $(BUILD_DIR)/ci_times
	@echo "ci: $(JOBS) CPUs, steps $(CI_STEPS)"
	@for step in $(CI_STEPS); do $(MAKE) --no-print-directory ci-step-$$step; done
	@echo "ci: step times"; awk '{ printf "  %-24s %6d s\n", $$1, $$2 }' $(BUILD_DIR)/ci_times
	@if [ -s $(BUILD_DIR)/ci_failed ]; then \
	  echo "ci: FAILED in $$(tr '\n' ' ' < $(BUILD_DIR)/ci_failed)"; exit 1; fi; \
	echo "ci: passed"

ci-step-%:
	@start=$$(date +%s); rc=0; limit=$(TIMEOUT_$*); \
	if [ -z "$$limit" ]; then echo "ci: $* has no time-out"; limit=1; rc=2; fi; \
	if [ -n "$${CI_DEADLINE:-}" ]; then \
	  left=$$(( CI_DEADLINE - start )); \
	  if [ $$left -lt $$limit ]; then limit=$$left; fi; \
	  if [ $$limit -lt 1 ]; then limit=1; fi; fi; \
	if [ $$rc -eq 0 ]; then setsid -w sh -c 'echo $$$$ > $(BUILD_DIR)/ci_session; \
	  exec timeout --kill-after=30 '$$limit' $(MAKE) --no-print-directory $*' || rc=$$?; fi; \
	took=$$(( $$(date +%s) - start )); \
	echo "ci: $* took $$took s"; echo "$* $$took" >> $(BUILD_DIR)/ci_times; \
	if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then \
	  echo "ci: $* timed out after $$limit s"; \
	  pkill -KILL -s $$(cat $(BUILD_DIR)/ci_session) || true; fi; \
	if [ $$rc -ne 0 ]; then echo "ci: $* FAILED"; echo $* >> $(BUILD_DIR)/ci_failed; fi

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

# The four builds run side by side. Each check keeps its own log, -k lets
# every check finish, and any failure fails the target.
PARALLEL := $(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target

lint:
	@$(PARALLEL) $(addprefix verilator-lint-,$(BUILDS)) $(addprefix slang-lint-,$(BUILDS))

lint-%:
	@$(PARALLEL) verilator-lint-$* slang-lint-$*

verilator-lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	@$(VERILATOR_LINT) --top-module nnq_top +define+NNQ_BUILD=$(CFG_$*) -f rtl/nnq.f \
	  > $(BUILD_DIR)/lint/verilator_$*.log 2>&1; rc=$$?; \
	  cat $(BUILD_DIR)/lint/verilator_$*.log; \
	  if [ $$rc -ne 0 ] || grep -q '^%\(Warning\|Error\)' $(BUILD_DIR)/lint/verilator_$*.log; then \
	    echo "lint $*: verilator FAILED"; exit 1; fi; \
	  echo "lint $*: verilator passed"

slang-lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	@$(SLANG_LINT) --top nnq_top -DNNQ_BUILD=$(CFG_$*) -f rtl/nnq.f \
	  > $(BUILD_DIR)/lint/slang_$*.log 2>&1; rc=$$?; \
	  cat $(BUILD_DIR)/lint/slang_$*.log; \
	  if [ $$rc -ne 0 ] || grep -q 'warning:\|error:' $(BUILD_DIR)/lint/slang_$*.log; then \
	    echo "lint $*: slang FAILED"; exit 1; fi; \
	  echo "lint $*: slang passed"

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------

elab:
	@$(PARALLEL) $(addprefix elab-,$(BUILDS))

# Lint and elaboration together, as CI runs them
lint-elab:
	@$(PARALLEL) $(addprefix verilator-lint-,$(BUILDS)) $(addprefix slang-lint-,$(BUILDS)) \
	  $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab $*"
	@$(call ELAB_CMD,$(CFG_$*)) > $(BUILD_DIR)/elab/$*.log 2>&1; rc=$$?; \
	  tail -n 20 $(BUILD_DIR)/elab/$*.log; \
	  if [ $$rc -ne 0 ]; then echo "elab $*: FAILED"; exit 1; fi; \
	  echo "elab $*: passed"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# The model self-tests run beside the simulations, and both must pass
test:
	@mkdir -p $(BUILD_DIR)
	@python3 -m pytest -q dv/model > $(BUILD_DIR)/model-test.log 2>&1 & model=$$!; \
	python3 scripts/run_tests.py --sim "$(SIM_RUN)" --build $(TEST_DIR) \
	  --jobs $(JOBS) --tier $(TIER) $(TESTLIST); rc=$$?; \
	wait $$model || rc=1; \
	echo "model self-tests:"; tail -n 30 $(BUILD_DIR)/model-test.log; exit $$rc

model-test:
	@python3 -m pytest -q dv/model

# -----------------------------------------------------------------------------
# Coverage (lines and branches of dv/coverlist under Verilator)
# -----------------------------------------------------------------------------

# A total below COVERAGE_MIN, or a cover point of dv/cover that is not hit and
# not listed in dv/cover/unhit.txt, fails the target. COVERAGE_REPORT=--report-only
# prints them as misses instead, while failed tests and bad data still fail.
COVERAGE_DIR    ?= $(BUILD_DIR)/coverage
COVERAGE_MIN    ?= 90
COVERAGE_REPORT ?=

coverage:
	@start=$$(date +%s); \
	python3 scripts/run_tests.py --sim scripts/cocotb_verilator.sh --build $(COVERAGE_DIR) \
	  --jobs $(JOBS) --timeout 900 dv/coverlist; rc=$$?; \
	python3 scripts/coverage_report.py --testlist dv/coverlist --build $(COVERAGE_DIR) \
	  --min $(COVERAGE_MIN) --merged $(COVERAGE_DIR)/merged.dat $(COVERAGE_REPORT) || rc=1; \
	echo "coverage: $$(( $$(date +%s) - start )) s"; exit $$rc

# -----------------------------------------------------------------------------
# Formal (proofs at the layout size, see formal/README.rst)
# -----------------------------------------------------------------------------

# abc can hang with a long TMPDIR, so it runs in /tmp. The two proofs run
# side by side.
FORMAL_DIR ?= $(BUILD_DIR)/formal
FORMAL_TIMEOUT := 900
FORMAL_SBY     := TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -j $(JOBS)

formal:
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); rc=0; \
	cd $(ROOT)/formal || exit 1; \
	$(FORMAL_SBY) --prefix $(FORMAL_DIR)/supervisor supervisor.sby prove prove_window \
	  > $(FORMAL_DIR)/supervisor.log 2>&1 & supervisor=$$!; \
	$(FORMAL_SBY) --prefix $(FORMAL_DIR)/tap_update tap_update.sby prove \
	  > $(FORMAL_DIR)/tap_update.log 2>&1 & tap_update=$$!; \
	for proof in supervisor tap_update; do \
	  eval wait \$$$$proof; code=$$?; \
	  if [ $$code -eq 124 ]; then echo "formal: $$proof timed out after $(FORMAL_TIMEOUT) s"; fi; \
	  if [ $$code -ne 0 ]; then rc=1; fi; \
	done; \
	grep -h 'DONE\|summary: Elapsed clock' $(FORMAL_DIR)/supervisor.log $(FORMAL_DIR)/tap_update.log; \
	echo "formal: $$(( $$(date +%s) - start )) s"; \
	if [ $$rc -ne 0 ]; then echo "formal: FAILED"; fi; exit $$rc

formal-cover:
	@mkdir -p $(FORMAL_DIR)
	@cd $(ROOT)/formal && TMPDIR=/tmp timeout 2000 sby -f --prefix $(FORMAL_DIR)/supervisor supervisor.sby cover160

# -----------------------------------------------------------------------------
# Mutants (deliberate test bugs, each applied to a copy of the repository)
# -----------------------------------------------------------------------------

# Processes of one equivalence proof, which runs beside the test of its row
PROOF_JOBS ?= $(shell n=$$(( $(JOBS) / 2 )); [ $$n -ge 1 ] && echo $$n || echo 1)

# MUTANT_BASELINE names the build folder of a make test whose results stand
# for the runs without a fault
MUTANT_BASELINE ?=

mutants:
	@start=$$(date +%s); rc=0; \
	python3 scripts/mutants.py run --sim "$(SIM_RUN)" --jobs $(JOBS) --proof-jobs $(PROOF_JOBS) \
	  $(if $(MUTANT_BASELINE),--baseline $(MUTANT_BASELINE)) || rc=1; \
	echo "mutants: $$(( $$(date +%s) - start )) s"; exit $$rc

clean:
	rm -rf $(BUILD_DIR)
