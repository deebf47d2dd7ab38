# ============================================================================
# Makefile  Lint, tests, elaboration and flow targets
# ============================================================================

include tools/tools.mk
include tools/synth.mk

BUILD   := build
SEED    ?= 1
JOBS    ?= $(shell nproc)
UNITS   := delay_mem tap_ctrl farrow_bank combiner regs noise
TOPS    := duplex

.PHONY: all check lint test elab unit mutants synth

all: check

include dv/model/model.mk
include dv/tests.mk
include dv/accuracy/accuracy.mk
include dv/accuracy/noise.mk

# ============================================================================
# Continuous integration
# ============================================================================

# Every step runs, and the closing line counts the steps that passed.
CHECK_STEPS := lint elab model-selftest unit test-top accuracy latency noise-stats mutants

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
# Lint and elaboration of the Duplex build
# ============================================================================

DUPLEX_TOP   := hce_duplex_top
DUPLEX_F     := rtl/hce_duplex.f
MODELS_F     := rtl/models/models.f
MACRO_MODELS := $(filter %.v,$(shell cat $(MODELS_F) 2>/dev/null))
MACROS       := $(basename $(notdir $(MACRO_MODELS)))
LINT_WAIVERS := lint/verilator.vlt

# Both linters run, and the target fails if either finds anything
lint:
	@status=0; \
	$(call LINT_VLT_RUN,$(DUPLEX_TOP),$(DUPLEX_F) $(MODELS_F),$(LINT_WAIVERS)) || status=1; \
	$(call LINT_SLANG_RUN,$(DUPLEX_TOP),$(DUPLEX_F) $(MODELS_F)) || status=1; \
	exit $$status

# The macros are kept as black boxes, so their models are not judged
elab:
	@test -n "$(MACROS)" || (echo "no macro models in $(MODELS_F)"; exit 1)
	$(call ELAB_RUN,$(DUPLEX_TOP),$(DUPLEX_F),$(MACRO_MODELS),$(MACROS))
