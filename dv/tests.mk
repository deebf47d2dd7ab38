# ============================================================================
# tests.mk  Top-level testbench runs
# ============================================================================

TOP_BUILD  := $(BUILD)/top
TOP_FILES  := dv/tb/files_duplex.f
TOP_CASES  := dv/tests/cases/top_tests.txt
# Runs that fail for a listed known issue, "<run> <reason>" a line; they are
# reported and do not fail the target
TOP_KNOWN  := dv/tests/cases/known_issues.txt
TOP_BENCH  := tb_duplex
TOP_DUT    := hce_duplex_top
TOP_JOBS   ?= $(or $(JOBS),$(shell nproc))

# One run per case line, named <test>.<seed> or <test>.<seed>.randinit
TOP_RUNS   := $(shell sed -e 's/\#.*//' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$$//' \
                -e '/^$$/d' -e 's/[[:space:]][[:space:]]*/./g' $(TOP_CASES) 2>/dev/null)

# Runs of the longest tests start first, so that none is left alone at the end
TOP_LONG   := noise_power host_stress noise_bits play_random
TOP_ORDER   = $(foreach test,$(TOP_LONG),$(filter $(test).%,$(TOP_RUNS))) \
              $(filter-out $(addsuffix .%,$(TOP_LONG)),$(TOP_RUNS))

# The runs load the reference model from its library, built once, rather
# than each compiling its sources
TOP_SIM_F  := $(TOP_BUILD)/files.f

$(TOP_SIM_F): $(TOP_FILES)
	@mkdir -p $(@D)
	@$(call model_files_f,$(TOP_FILES),$@)

top_word    = $(word $(2),$(subst ., ,$(1)))
top_options = $(call SIM_SEED,$(call top_word,$(1),2)) \
              $(if $(call top_word,$(1),3),$(call SIM_RANDINIT,$(call top_word,$(1),2),$(TOP_DUT)))
top_command = $(SIM) -f $(TOP_SIM_F) $(call SIM_DPI_LIB,$(abspath $(MODEL_LIB))) --top $(TOP_BENCH) $(SIM_DEFINES) $(call top_options,$(1)) \
              +TEST=$(call top_word,$(1),1) > $(TOP_BUILD)/$(1).log 2>&1; \
              echo "simulator exit $$?" >> $(TOP_BUILD)/$(1).log

.PHONY: test-top

# A run passes when its log holds its TEST PASSED line and the simulator
# ended without an error, so a failed bound assertion also fails the run.
test-top: $(TOP_SIM_F) $(MODEL_LIB)
	@test -n "$(TOP_RUNS)" || (echo "no runs in $(TOP_CASES)"; exit 1)
	@mkdir -p $(TOP_BUILD)
	@rm -f $(TOP_BUILD)/*.log
	@$(MAKE) --no-print-directory -k $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j$(TOP_JOBS)) \
	  $(addprefix top-run-,$(TOP_ORDER)) || true
	@passed=0; failed=0; known=0; \
	for run in $(TOP_RUNS); do \
	  name=$${run%%.*}; \
	  if grep -q "^TEST PASSED $$name$$" $(TOP_BUILD)/$$run.log \
	     && grep -q "^simulator exit 0$$" $(TOP_BUILD)/$$run.log; then \
	    passed=$$((passed + 1)); \
	    grep -q "^$$run " $(TOP_KNOWN) && echo "KNOWN ISSUE NOW PASSES $$run"; \
	  elif grep -q "^$$run " $(TOP_KNOWN); then \
	    known=$$((known + 1)); \
	    echo "KNOWN ISSUE $$run: $$(grep "^$$run " $(TOP_KNOWN) | cut -d' ' -f2-)"; \
	  else \
	    failed=$$((failed + 1)); \
	    echo "FAILED $$run, see $(TOP_BUILD)/$$run.log"; \
	  fi; \
	done; \
	echo "known issues failing: $$known"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# One run of the list, judged by test-top
top-run-%: $(TOP_SIM_F) $(MODEL_LIB)
	@$(call top_command,$*)

# One top-level test on seed 1, as the mutant table names it (top-<test>)
.PHONY: top-%
top-%: $(TOP_SIM_F) $(MODEL_LIB)
	@mkdir -p $(TOP_BUILD)
	@$(call top_command,$*.1)
	@grep -q "^TEST PASSED $*$$" $(TOP_BUILD)/$*.1.log && grep -q "^simulator exit 0$$" $(TOP_BUILD)/$*.1.log \
	  || (tail -20 $(TOP_BUILD)/$*.1.log; exit 1)
	@echo "top $* passed"

elab-top-%: $(TOP_SIM_F) $(MODEL_LIB)
	@mkdir -p $(TOP_BUILD)
	@$(SIM_ELAB) -f $(TOP_FILES) --top $(TOP_BENCH) $(SIM_DEFINES) > $(TOP_BUILD)/elab.log 2>&1
