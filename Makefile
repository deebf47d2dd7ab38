# ============================================================================
# Makefile  Lint, tests, elaboration and flow targets
# ============================================================================

# The flow includes below hold rules, so the default goal is named here
.DEFAULT_GOAL := all

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

BUILD   := build
SEED    ?= 1
JOBS    ?= $(shell nproc)

# A sub-make joins the jobserver of the make that calls it, and starts its own
# with JOBS slots when it runs alone. Work started outside make, such as the
# runs of a Python script, waits for a slot of its own through SLOT, and the
# script that starts it lends its own slot back while it waits (SLOT --lend).
PARALLEL = $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))
SLOT    := $(CURDIR)/.ci/slot
UNITS   := delay_mem tap_ctrl farrow_bank combiner regs noise seq
# Unit testbenches of the CIR accumulator, which has no coverage run yet
CIR_UNITS := cir_corr cir_detect
TOPS    := duplex

.PHONY: all check lint test elab unit mutants synth

all: check

include dv/model/model.mk
include dv/model/cir_model.mk
include dv/tests.mk
include dv/tests_array.mk
include dv/tests_cir.mk
include dv/cir/cir.mk
include dv/accuracy/accuracy.mk
include dv/accuracy/noise.mk
include formal/formal.mk
include dv/coverage.mk

# ============================================================================
# Continuous integration
# ============================================================================

CHECK_STEPS := lint elab model-selftest cir-model-selftest cir-crosscheck cir-physical unit test-top test-array test-cir accuracy latency noise-stats coverage formal mutants
CHECK_BUILD := $(BUILD)/check

# Start order, longest first, so that the short steps fill the slots behind
# the long ones. Coverage leads because its build alone holds a slot for
# minutes before any of its runs can start.
CHECK_ORDER := coverage mutants formal test-top test-array test-cir accuracy noise-stats lint latency \
               unit model-selftest cir-model-selftest cir-crosscheck cir-physical elab
CHECK_ORDER += $(filter-out $(CHECK_ORDER),$(CHECK_STEPS))

# Every step runs beside the others on the JOBS slots, and writes its log to
# build/check. The closing line counts the steps that passed, and a step with
# no status file, because it crashed or its shared build failed, counts as
# failed.
check:
	@rm -rf $(CHECK_BUILD)
	@mkdir -p $(CHECK_BUILD)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target \
	  $(addprefix check-,$(filter $(CHECK_STEPS),$(CHECK_ORDER))); \
	passed=0; failed=0; \
	for step in $(CHECK_STEPS); do \
	  set -- $$(cat $(CHECK_BUILD)/$$step.times 2> /dev/null) - -; \
	  [ "$$1" = - ] || printf '%-16s started at %5d s, took %5d s\n' $$step $$(($$1 - start)) $$(($$2 - $$1)); \
	  if [ "$$(cat $(CHECK_BUILD)/$$step.status 2> /dev/null)" = 0 ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "STEP FAILED $$step"; \
	  fi; \
	done; \
	echo "check took $$(( $$(date +%s) - start )) s"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Builds that several steps read are made once, ahead of them
check-test-top check-test-array check-coverage: check-model-lib

check-model-lib:
	@$(MAKE) --no-print-directory model-lib

# The proof tasks start together, so each one waits for a slot of its own
CHECK_RUN_formal = $(SLOT) --lend $(MAKE) --no-print-directory formal SBY="$(SLOT) $(SBY)"

check-%:
	@start=$$(date +%s); \
	$(or $(CHECK_RUN_$*),$(MAKE) --no-print-directory $*) > $(CHECK_BUILD)/$*.log 2>&1; \
	echo $$? > $(CHECK_BUILD)/$*.status; \
	echo $$start $$(date +%s) > $(CHECK_BUILD)/$*.times
	@echo "=== $*"
	@cat $(CHECK_BUILD)/$*.log
	@set -- $$(cat $(CHECK_BUILD)/$*.times); \
	echo "=== $* $$(test "$$(cat $(CHECK_BUILD)/$*.status)" = 0 && echo passed || echo FAILED), $$(($$2 - $$1)) s"

test: model-selftest unit test-top

# ============================================================================
# Unit testbenches
# ============================================================================

unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@$(SIM) -f dv/unit/$*/files.f --top tb_$* $(call SIM_SEED,$(SEED)) $(SIM_DEFINES) \
	  > $(BUILD)/unit/$*/sim.log 2>&1 || (tail -40 $(BUILD)/unit/$*/sim.log; exit 1)
	@grep -q "^TEST PASSED" $(BUILD)/unit/$*/sim.log || (tail -40 $(BUILD)/unit/$*/sim.log; exit 1)
	@echo "unit $* passed"

elab-unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@$(SIM_ELAB) -f dv/unit/$*/files.f --top tb_$* $(SIM_DEFINES) > $(BUILD)/unit/$*/elab.log 2>&1

# Units run side by side, and every failure is reported
unit:
	@$(MAKE) --no-print-directory -k $(PARALLEL) --output-sync=target $(addprefix unit-,$(UNITS) $(CIR_UNITS))

# ============================================================================
# Mutants
# ============================================================================

mutants:
	$(SLOT) --lend python3 dv/mutants/run.py --jobs $(JOBS)

# ============================================================================
# Lint and elaboration of the Duplex and Array builds and the CIR accumulator
# ============================================================================

DUPLEX_TOP   := hce_duplex_top
DUPLEX_F     := rtl/hce_duplex.f
ARRAY_TOP    := hce_array_top
ARRAY_F      := rtl/hce_array.f
CIR_TOP      := hce_cir_top
CIR_F        := rtl/hce_cir.f
LINT_BUILDS  := DUPLEX ARRAY CIR
MODELS_F     := rtl/models/models.f
MACRO_MODELS := $(filter %.v,$(shell cat $(MODELS_F) 2>/dev/null))
MACROS       := $(basename $(notdir $(MACRO_MODELS)))
LINT_WAIVERS := lint/verilator.vlt

# Both builds must name the same units, and only their top files differ
LIST_UNITS = grep -v -e '^//' -e '_top\.v$$' $(1)

# Both linters run on both builds side by side, and the target fails on any
# finding
LINT_RUNS := $(foreach build,$(LINT_BUILDS),lint-verilator-$(build) lint-slang-$(build))
ELAB_RUNS := $(addprefix elab-build-,$(LINT_BUILDS))

.PHONY: lint-lists $(LINT_RUNS) $(ELAB_RUNS)

lint:
	@$(MAKE) --no-print-directory -k $(PARALLEL) --output-sync=target lint-lists $(LINT_RUNS)

lint-lists:
	@test "$$($(call LIST_UNITS,$(DUPLEX_F)))" = "$$($(call LIST_UNITS,$(ARRAY_F)))" \
	  || { echo "$(DUPLEX_F) and $(ARRAY_F) list different units"; exit 1; }

$(filter lint-verilator-%,$(LINT_RUNS)): lint-verilator-%:
	@echo "lint $($*_TOP) verilator"
	@$(call LINT_VLT_RUN,$($*_TOP),$($*_F) $(MODELS_F),$(LINT_WAIVERS))

$(filter lint-slang-%,$(LINT_RUNS)): lint-slang-%:
	@echo "lint $($*_TOP) slang"
	@$(call LINT_SLANG_RUN,$($*_TOP),$($*_F) $(MODELS_F))

# The macros are kept as black boxes, so their models are not judged
elab:
	@test -n "$(MACROS)" || (echo "no macro models in $(MODELS_F)"; exit 1)
	@$(MAKE) --no-print-directory -k $(PARALLEL) --output-sync=target $(ELAB_RUNS)

$(ELAB_RUNS): elab-build-%:
	@echo "elab $($*_TOP)"
	@$(call ELAB_RUN,$($*_TOP),$($*_F),$(MACRO_MODELS),$(MACROS))
