# ============================================================================
# tests_cir.mk  CIR accumulator top-level testbench runs
# ============================================================================

CIR_BUILD     := $(BUILD)/cir
CIR_FILES     := dv/tb/files_cir.f
CIR_CASES     := dv/tests/cases/cir_tests.txt
# Runs that fail for a listed known issue, "<run> <reason>" a line; they are
# reported and do not fail the target
CIR_KNOWN     := dv/tests/cases/cir_known_issues.txt
CIR_BENCH     := tb_cir
CIR_DUT       := hce_cir_top
CIR_JOBS      ?= $(or $(JOBS),2)
CIR_MODEL_LIB ?= build/model/libhce_cir_model.so

# One run per case line, named <test>.<seed> or <test>.<seed>.randinit
CIR_RUNS := $(shell sed -e 's/\#.*//' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$$//' \
              -e '/^$$/d' -e 's/[[:space:]][[:space:]]*/./g' $(CIR_CASES) 2>/dev/null)

# Tests of the list, each with its own target cir-<test>
CIR_TESTS := $(sort $(foreach run,$(CIR_RUNS),$(firstword $(subst ., ,$(run)))))

# Runs of the longest tests start first, so that none is left alone at the end
CIR_LONG  := full_scale_long done_time abort_phases config_before_start
CIR_ORDER  = $(foreach test,$(CIR_LONG),$(filter $(test).%,$(CIR_RUNS))) \
             $(filter-out $(addsuffix .%,$(CIR_LONG)),$(CIR_RUNS))

# The runs load the reference model from its library, so the model's C
# sources are left out of the file list they read
CIR_SIM_F := $(CIR_BUILD)/files.f

$(CIR_SIM_F): $(CIR_FILES)
	@mkdir -p $(@D)
	@grep -v -e '\.c$$' $(CIR_FILES) > $@

cir_word    = $(word $(2),$(subst ., ,$(1)))
cir_options = $(call SIM_SEED,$(call cir_word,$(1),2)) \
              $(if $(call cir_word,$(1),3),$(call SIM_RANDINIT,$(call cir_word,$(1),2),$(CIR_DUT)))
cir_command = $(SIM) -f $(CIR_SIM_F) $(call SIM_DPI_LIB,$(abspath $(CIR_MODEL_LIB))) --top $(CIR_BENCH) \
              $(SIM_DEFINES) $(call cir_options,$(1)) +TEST=$(call cir_word,$(1),1) \
              > $(CIR_BUILD)/$(1).log 2>&1; \
              echo "simulator exit $$?" >> $(CIR_BUILD)/$(1).log
cir_passed  = grep -q "^TEST PASSED $(call cir_word,$(1),1)$$" $(CIR_BUILD)/$(1).log \
              && grep -q "^simulator exit 0$$" $(CIR_BUILD)/$(1).log

.PHONY: test-cir cir-model-built cir-done-time $(addprefix cir-,$(CIR_TESTS))

cir-model-built:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) cir-model-lib

# A run passes when its log holds its TEST PASSED line and the simulator
# ended without an error, so a failed bound assertion also fails the run.
test-cir: $(CIR_SIM_F) cir-model-built
	@test -n "$(CIR_RUNS)" || (echo "no runs in $(CIR_CASES)"; exit 1)
	@mkdir -p $(CIR_BUILD)
	@rm -f $(CIR_BUILD)/*.log
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j$(CIR_JOBS)) \
	  $(addprefix cir-run-,$(CIR_ORDER)) || true
	@passed=0; failed=0; known=0; \
	for run in $(CIR_RUNS); do \
	  name=$${run%%.*}; \
	  if grep -q "^TEST PASSED $$name$$" $(CIR_BUILD)/$$run.log 2>/dev/null \
	     && grep -q "^simulator exit 0$$" $(CIR_BUILD)/$$run.log; then \
	    passed=$$((passed + 1)); \
	    grep -q "^$$run " $(CIR_KNOWN) && echo "KNOWN ISSUE NOW PASSES $$run"; \
	  elif grep -q "^$$run " $(CIR_KNOWN); then \
	    known=$$((known + 1)); \
	    echo "KNOWN ISSUE $$run: $$(grep "^$$run " $(CIR_KNOWN) | cut -d' ' -f2-)"; \
	  else \
	    failed=$$((failed + 1)); \
	    echo "FAILED $$run, see $(CIR_BUILD)/$$run.log"; \
	  fi; \
	done; \
	echo "known issues failing: $$known"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# One run of the list, judged by test-cir
cir-run-%: $(CIR_SIM_F) cir-model-built
	@mkdir -p $(CIR_BUILD)
	@$(call cir_command,$*)

# The DONE time of the extreme configurations against its formula
cir-done-time: $(CIR_SIM_F) cir-model-built
	@mkdir -p $(CIR_BUILD)
	@$(call cir_command,done_time.1)
	@grep -e "^done time:" -e "^DONE_FIXED" $(CIR_BUILD)/done_time.1.log || true
	@$(call cir_passed,done_time.1) || (tail -20 $(CIR_BUILD)/done_time.1.log; exit 1)
	@echo "cir done time passed"

# One test on seed 1
$(addprefix cir-,$(CIR_TESTS)): cir-%: $(CIR_SIM_F) cir-model-built
	@mkdir -p $(CIR_BUILD)
	@$(call cir_command,$*.1)
	@$(call cir_passed,$*.1) || (tail -20 $(CIR_BUILD)/$*.1.log; exit 1)
	@echo "cir $* passed"

# Elaboration of the testbench alone, for the mutant runs
$(addprefix elab-cir-,$(CIR_TESTS)): elab-cir-%: $(CIR_SIM_F)
	@mkdir -p $(CIR_BUILD)
	@$(SIM_ELAB) -f $(CIR_SIM_F) --top $(CIR_BENCH) $(SIM_DEFINES) > $(CIR_BUILD)/elab.log 2>&1
