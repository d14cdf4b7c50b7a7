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
CI_STEPS += cdc-lint-elab cdc-test cdc-coverage cdc-formal cdc-mutants

# Time-outs in seconds, at least three times a step's time on two CPUs
TIMEOUT_lint-elab := 1200
TIMEOUT_test      := 3600
TIMEOUT_coverage  := 2400
TIMEOUT_formal    := 1800
TIMEOUT_mutants   := 2400

TIMEOUT_cdc-lint-elab := 600
TIMEOUT_cdc-test      := 1200
TIMEOUT_cdc-coverage  := 1200
TIMEOUT_cdc-formal    := 900
TIMEOUT_cdc-mutants   := 1200

# A step that hangs fails the run with its name instead of being cut off.
# CI_DEADLINE (seconds since the epoch, set by .ci/run) shortens a step's
# time-out to the time left, so a late hang is also reported by name. The
# steps run in turn and the run fails at the end if any of them failed. Each
# step has a session of its own, so a time-out also ends the processes that a
# step's own time-outs had put in groups of their own.
#
# The mutant runner takes its runs without a fault from make test
ci: export MUTANT_BASELINE = $(TEST_DIR)
ci: export CDC_MUTANT_BASELINE = $(CDC_TEST_DIR)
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

# SNR penalty at a bit error ratio of 1e-4 on the model, outside CI
.PHONY: ber-penalty
ber-penalty:
	@mkdir -p $(BUILD_DIR)
	@python3 dv/model/ber_penalty.py --jobs $(JOBS) --out $(BUILD_DIR)/ber_penalty.txt

# -----------------------------------------------------------------------------
# Coverage (lines and branches of dv/coverlist under Verilator)
# -----------------------------------------------------------------------------

# A total below COVERAGE_MIN, or a cover point of dv/cover that is not hit and
# not listed in dv/cover/unhit.txt, fails the target. COVERAGE_REPORT=--report-only
# prints them as misses instead, while failed tests and bad data still fail.
COVERAGE_DIR    ?= $(BUILD_DIR)/coverage
COVERAGE_MIN    ?= 90
COVERAGE_REPORT ?=

# Both blocks' coverage runs keep their Verilator models in one folder, so
# Verilator's run-time library is built once for both
VERILATOR_MODELS ?= $(BUILD_DIR)/verilator-models
coverage cdc-coverage: export NNQ_VERILATOR_MODELS ?= $(VERILATOR_MODELS)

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
	  --skip-units cdc $(if $(MUTANT_BASELINE),--baseline $(MUTANT_BASELINE)) || rc=1; \
	echo "mutants: $$(( $$(date +%s) - start )) s"; exit $$rc

clean:
	rm -rf $(BUILD_DIR)

# -----------------------------------------------------------------------------
# CD compensator
# -----------------------------------------------------------------------------

CDC_BUILDS      := default reduced
CDC_CFG_default := NNQ_CDC_CFG_DEFAULT
CDC_CFG_reduced := NNQ_CDC_CFG_REDUCED
CDC_TESTLIST    ?= dv/cdc/testlist
CDC_TEST_DIR    ?= $(BUILD_DIR)/cdc-test

.PHONY: cdc-lint-elab cdc-lint cdc-elab cdc-test cdc-formal cdc-coverage cdc-mutants

cdc-lint-elab:
	@$(PARALLEL) $(addprefix cdc-verilator-lint-,$(CDC_BUILDS)) \
	  $(addprefix cdc-slang-lint-,$(CDC_BUILDS)) $(addprefix cdc-elab-,$(CDC_BUILDS))

cdc-lint:
	@$(PARALLEL) $(addprefix cdc-verilator-lint-,$(CDC_BUILDS)) $(addprefix cdc-slang-lint-,$(CDC_BUILDS))

cdc-elab:
	@$(PARALLEL) $(addprefix cdc-elab-,$(CDC_BUILDS))

cdc-verilator-lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	@$(VERILATOR_LINT) --top-module nnq_cdc_top +define+NNQ_CDC_BUILD=$(CDC_CFG_$*) -f rtl/cdc/cdc.f \
	  > $(BUILD_DIR)/lint/verilator_cdc_$*.log 2>&1; rc=$$?; \
	  cat $(BUILD_DIR)/lint/verilator_cdc_$*.log; \
	  if [ $$rc -ne 0 ] || grep -q '^%\(Warning\|Error\)' $(BUILD_DIR)/lint/verilator_cdc_$*.log; then \
	    echo "lint cdc $*: verilator FAILED"; exit 1; fi; \
	  echo "lint cdc $*: verilator passed"

cdc-slang-lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	@$(SLANG_LINT) --top nnq_cdc_top -DNNQ_CDC_BUILD=$(CDC_CFG_$*) -f rtl/cdc/cdc.f \
	  > $(BUILD_DIR)/lint/slang_cdc_$*.log 2>&1; rc=$$?; \
	  cat $(BUILD_DIR)/lint/slang_cdc_$*.log; \
	  if [ $$rc -ne 0 ] || grep -q 'warning:\|error:' $(BUILD_DIR)/lint/slang_cdc_$*.log; then \
	    echo "lint cdc $*: slang FAILED"; exit 1; fi; \
	  echo "lint cdc $*: slang passed"

cdc-elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab cdc $*"
	@$(call CDC_ELAB_CMD,$(CDC_CFG_$*)) > $(BUILD_DIR)/elab/cdc_$*.log 2>&1; rc=$$?; \
	  tail -n 20 $(BUILD_DIR)/elab/cdc_$*.log; \
	  if [ $$rc -ne 0 ]; then echo "elab cdc $*: FAILED"; exit 1; fi; \
	  echo "elab cdc $*: passed"

# Model self-tests beside the simulations, as in make test. The model's
# long-tier runs (the dispersion search and the model chain) carry the mark
# long and run with TIER=long only.
CDC_PYTEST_MARK_ci   := not long
CDC_PYTEST_MARK_long := long or not long

cdc-test:
	@mkdir -p $(BUILD_DIR)
	@python3 -m pytest -q -m "$(CDC_PYTEST_MARK_$(TIER))" dv/cdc/model > $(BUILD_DIR)/cdc-model-test.log 2>&1 & model=$$!; \
	python3 scripts/run_tests.py --sim "$(SIM_RUN)" --build $(CDC_TEST_DIR) \
	  --jobs $(JOBS) --tier $(TIER) $(CDC_TESTLIST); rc=$$?; \
	wait $$model || rc=1; \
	echo "compensator model self-tests:"; tail -n 30 $(BUILD_DIR)/cdc-model-test.log; exit $$rc

# Proofs of the reduced build (see formal/README.rst), one task per rule. The
# tasks share one sby run, because the runs of one file share a status
# database, and take JOBS processes side by side. A task that fails, times out
# or ends undecided fails the target, and so does a task without a verdict.
CDC_FORMAL_TASKS := owner swap blocks count engine cover

cdc-formal:
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); rc=0; \
	cd $(ROOT)/formal || exit 1; \
	$(FORMAL_SBY) --prefix $(FORMAL_DIR)/cdc cdc.sby $(CDC_FORMAL_TASKS) \
	  > $(FORMAL_DIR)/cdc.log 2>&1 || rc=$$?; \
	if [ $$rc -eq 124 ]; then echo "cdc-formal: timed out after $(FORMAL_TIMEOUT) s"; \
	elif [ $$rc -ne 0 ]; then echo "cdc-formal: sby ended with code $$rc"; fi; \
	for task in $(CDC_FORMAL_TASKS); do \
	  grep -h "cdc_$$task\] \(DONE\|summary: Elapsed clock\|summary: *reached\|summary: *unreached\)" \
	    $(FORMAL_DIR)/cdc.log; \
	  if ! grep -q "cdc_$$task\] DONE (PASS" $(FORMAL_DIR)/cdc.log; then \
	    echo "cdc-formal: $$task FAILED"; rc=1; fi; \
	done; \
	echo "cdc-formal: $$(( $$(date +%s) - start )) s"; \
	if [ $$rc -ne 0 ]; then echo "cdc-formal: FAILED"; fi; exit $$rc

# Coverage of rtl/cdc and rtl/common by dv/cdc/coverlist under Verilator, with
# the block's own exclusions, cover checkers and list of unhit points.
# COVERAGE_MIN and COVERAGE_REPORT act as in make coverage.
CDC_COVERAGE_DIR ?= $(BUILD_DIR)/cdc-coverage

cdc-coverage:
	@start=$$(date +%s); \
	python3 scripts/run_tests.py --sim scripts/cocotb_verilator.sh --build $(CDC_COVERAGE_DIR) \
	  --jobs $(JOBS) --timeout 900 dv/cdc/coverlist; rc=$$?; \
	python3 scripts/coverage_report.py --testlist dv/cdc/coverlist --build $(CDC_COVERAGE_DIR) \
	  --min $(COVERAGE_MIN) --merged $(CDC_COVERAGE_DIR)/merged.dat --rtl rtl/cdc/,rtl/common/ \
	  --exclusions dv/cdc/coverage_exclusions.txt --covers dv/cdc/cover/,rtl/cdc/ \
	  --cover-dir dv/cdc/cover --unhit dv/cdc/cover/unhit.txt $(COVERAGE_REPORT) || rc=1; \
	echo "cdc-coverage: $$(( $$(date +%s) - start )) s"; exit $$rc

# The compensator's rows of the mutant table, against its own test list
CDC_MUTANT_BASELINE ?=

cdc-mutants:
	@start=$$(date +%s); rc=0; \
	python3 scripts/mutants.py run --sim "$(SIM_RUN)" --jobs $(JOBS) --proof-jobs $(PROOF_JOBS) \
	  --units cdc --testlist $(CDC_TESTLIST) \
	  $(if $(CDC_MUTANT_BASELINE),--baseline $(CDC_MUTANT_BASELINE)) || rc=1; \
	echo "compensator mutants: $$(( $$(date +%s) - start )) s"; exit $$rc
