# ============================================================================
# Makefile  Lint, tests, elaboration and flow targets
# ============================================================================

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

BUILD   := build
SEED    ?= 1
JOBS    ?= $(shell nproc)
UNITS   := delay_mem tap_ctrl farrow_bank combiner regs noise seq
TOPS    := duplex

.PHONY: all check lint test elab unit mutants synth

all: check

include dv/model/model.mk
include dv/tests.mk
include dv/tests_array.mk
include dv/accuracy/accuracy.mk
include dv/accuracy/noise.mk
include formal/formal.mk
include dv/coverage.mk

# ============================================================================
# Continuous integration
# ============================================================================

# Every step runs, and the closing line counts the steps that passed.
CHECK_STEPS := lint elab model-selftest unit test-top test-array accuracy latency noise-stats coverage formal mutants

check:
	@mkdir -p $(BUILD)
	@passed=0; failed=0; \
	for step in $(CHECK_STEPS); do \
	  echo "=== $$step"; \
	  if $(MAKE) --no-print-directory $$step; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "STEP FAILED $$step"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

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
	@status=0; \
	printf '%s\n' $(UNITS) | xargs -P $(JOBS) -I '{}' $(MAKE) --no-print-directory unit-'{}' \
	  || status=1; \
	exit $$status

# ============================================================================
# Mutants
# ============================================================================

mutants:
	python3 dv/mutants/run.py --jobs $(JOBS)

# ============================================================================
# Lint and elaboration of the Duplex and Array builds
# ============================================================================

DUPLEX_TOP   := hce_duplex_top
DUPLEX_F     := rtl/hce_duplex.f
ARRAY_TOP    := hce_array_top
ARRAY_F      := rtl/hce_array.f
LINT_BUILDS  := DUPLEX ARRAY
MODELS_F     := rtl/models/models.f
MACRO_MODELS := $(filter %.v,$(shell cat $(MODELS_F) 2>/dev/null))
MACROS       := $(basename $(notdir $(MACRO_MODELS)))
LINT_WAIVERS := lint/verilator.vlt

# Both builds must name the same units, and only their top files differ
LIST_UNITS = grep -v -e '^//' -e '_top\.v$$' $(1)

# Both linters run on both builds, and the target fails on any finding
lint:
	@status=0; \
	if [ "$$($(call LIST_UNITS,$(DUPLEX_F)))" != "$$($(call LIST_UNITS,$(ARRAY_F)))" ]; then \
	  echo "$(DUPLEX_F) and $(ARRAY_F) list different units"; status=1; \
	fi; \
	$(foreach build,$(LINT_BUILDS), \
	echo "lint $($(build)_TOP)"; \
	$(call LINT_VLT_RUN,$($(build)_TOP),$($(build)_F) $(MODELS_F),$(LINT_WAIVERS)) || status=1; \
	$(call LINT_SLANG_RUN,$($(build)_TOP),$($(build)_F) $(MODELS_F)) || status=1;) \
	exit $$status

# The macros are kept as black boxes, so their models are not judged
elab:
	@test -n "$(MACROS)" || (echo "no macro models in $(MODELS_F)"; exit 1)
	@status=0; \
	$(foreach build,$(LINT_BUILDS), \
	echo "elab $($(build)_TOP)"; \
	$(call ELAB_RUN,$($(build)_TOP),$($(build)_F),$(MACRO_MODELS),$(MACROS)) || status=1;) \
	exit $$status
