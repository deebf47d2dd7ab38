# ============================================================================
# tests_array.mk  Array top-level testbench runs
# ============================================================================

ARRAY_BUILD  := $(BUILD)/array_tb
ARRAY_FILES  ?= dv/tb/files_array.f
ARRAY_CASES  := dv/tests/cases/array_tests.txt
ARRAY_BENCH  := tb_array
ARRAY_DUT    := hce_array_top
ARRAY_JOBS   ?= $(or $(JOBS),$(shell nproc))
# Runs that fail for a listed known issue, named array-<run> in the list
ARRAY_KNOWN  := dv/tests/cases/known_issues.txt

# One run per case line, named <test>.<seed> or <test>.<seed>.randinit
ARRAY_RUNS   := $(shell sed -e 's/\#.*//' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$$//' \
                  -e '/^$$/d' -e 's/[[:space:]][[:space:]]*/./g' $(ARRAY_CASES) 2>/dev/null)

# Runs of the longest tests start first, so that none is left alone at the end
ARRAY_LONG   := noise_power noise_bits host_stress
ARRAY_ORDER   = $(foreach test,$(ARRAY_LONG),$(filter $(test).%,$(ARRAY_RUNS))) \
                $(filter-out $(addsuffix .%,$(ARRAY_LONG)),$(ARRAY_RUNS))

# The runs load the reference model from its library, built once, rather
# than each compiling its sources
ARRAY_SIM_F  := $(ARRAY_BUILD)/files.f

$(ARRAY_SIM_F): $(ARRAY_FILES)
	@mkdir -p $(@D)
	@$(call model_files_f,$(ARRAY_FILES),$@)

# Every run works in its own folder, which links rtl and dv. The simulator
# builds the model sources in its working folder, and runs that share one
# can lose each other's intermediate files.
array_word    = $(word $(2),$(subst ., ,$(1)))
array_options = $(call SIM_SEED,$(call array_word,$(1),2)) \
                $(if $(call array_word,$(1),3),$(call SIM_RANDINIT,$(call array_word,$(1),2),$(ARRAY_DUT)))
array_folder  = mkdir -p $(ARRAY_BUILD)/$(1) && ln -sfn $(CURDIR)/rtl $(ARRAY_BUILD)/$(1)/rtl \
                && ln -sfn $(CURDIR)/dv $(ARRAY_BUILD)/$(1)/dv
array_command = $(call array_folder,$(1)) && (cd $(ARRAY_BUILD)/$(1) && $(SIM) -f $(abspath $(ARRAY_SIM_F)) \
                $(call SIM_DPI_LIB,$(abspath $(MODEL_LIB))) \
                --top $(ARRAY_BENCH) $(SIM_DEFINES) $(call array_options,$(1)) \
                +TEST=$(call array_word,$(1),1)) > $(ARRAY_BUILD)/$(1).log 2>&1; \
                echo "simulator exit $$?" >> $(ARRAY_BUILD)/$(1).log

.PHONY: test-array

# A run passes on its TEST PASSED line with a clean simulator exit, so a
# failed bound assertion fails it too
test-array: $(ARRAY_SIM_F) $(MODEL_LIB)
	@test -n "$(ARRAY_RUNS)" || (echo "no runs in $(ARRAY_CASES)"; exit 1)
	@mkdir -p $(ARRAY_BUILD)
	@rm -f $(ARRAY_BUILD)/*.log
	@$(MAKE) --no-print-directory -k $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j$(ARRAY_JOBS)) \
	  $(addprefix array-run-,$(ARRAY_ORDER)) || true
	@passed=0; failed=0; known=0; \
	for run in $(ARRAY_RUNS); do \
	  name=$${run%%.*}; \
	  if grep -q "^TEST PASSED $$name$$" $(ARRAY_BUILD)/$$run.log \
	     && grep -q "^simulator exit 0$$" $(ARRAY_BUILD)/$$run.log; then \
	    passed=$$((passed + 1)); \
	    grep -q "^array-$$run " $(ARRAY_KNOWN) && echo "KNOWN ISSUE NOW PASSES array-$$run"; \
	  elif grep -q "^array-$$run " $(ARRAY_KNOWN); then \
	    known=$$((known + 1)); \
	    echo "KNOWN ISSUE array-$$run: $$(grep "^array-$$run " $(ARRAY_KNOWN) | cut -d' ' -f2-)"; \
	  else \
	    failed=$$((failed + 1)); \
	    echo "FAILED $$run, see $(ARRAY_BUILD)/$$run.log"; \
	  fi; \
	done; \
	echo "known issues failing: $$known"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# One run of the list, judged by test-array
array-run-%: $(ARRAY_SIM_F) $(MODEL_LIB)
	@$(call array_command,$*)

# One Array test on seed 1
.PHONY: array-%
array-%: $(ARRAY_SIM_F) $(MODEL_LIB)
	@mkdir -p $(ARRAY_BUILD)
	@$(call array_command,$*.1)
	@grep -q "^TEST PASSED $*$$" $(ARRAY_BUILD)/$*.1.log \
	  && grep -q "^simulator exit 0$$" $(ARRAY_BUILD)/$*.1.log \
	  || (tail -20 $(ARRAY_BUILD)/$*.1.log; exit 1)
	@echo "array $* passed"

elab-array-%: $(ARRAY_SIM_F) $(MODEL_LIB)
	@mkdir -p $(ARRAY_BUILD)
	@$(SIM_ELAB) -f $(ARRAY_FILES) --top $(ARRAY_BENCH) $(SIM_DEFINES) > $(ARRAY_BUILD)/elab.log 2>&1
