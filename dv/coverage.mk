# ============================================================================
# coverage.mk  RTL line, branch and cover point coverage under Verilator
# ============================================================================

COV_BUILD     := $(BUILD)/coverage
COV_JOBS      ?= $(or $(JOBS),$(shell nproc))
COV_SEED      := 1
COV_VERILATOR ?= verilator
COV_MERGE     ?= verilator_coverage
COV_CC        ?= gcc
COV_CFLAGS    := -O2 -std=gnu11 -fPIC
COV_CASES     := dv/tests/cases/top_tests.txt
COV_KNOWN     := dv/tests/cases/known_issues.txt
COV_TOP_FILES := dv/tb/files_duplex.f
COV_COVER     := dv/checkers/hce_cover.sv
# The report covers the RTL of the emulator's builds. The CIR accumulator has
# no coverage run yet.
COV_LISTS     := rtl/hce_duplex.f rtl/hce_array.f
COV_MODEL_LIB  = $(abspath $(MODEL_BUILD))
COV_MAKEFILE  := $(firstword $(MAKEFILE_LIST))
COV_PARALLEL   = $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j$(COV_JOBS))

# Large model functions are split, because the C++ compiler takes minutes
# over the few that hold most of the design and the split costs no speed.
# The C++ build is a sub-make of ours rather than Verilator's own, so that it
# shares the job slots of the calling make, and its sources are joined into as
# many files as Verilator's own build would make.
COV_FLAGS     := --main --exe --timing --assert --coverage-line --coverage-user \
                 --timescale 1ps/1ps --output-split-cfuncs 1000 -DHCE_SIM \
                 dv/coverage/waivers.vlt

# These unit testbenches build without C++ optimization, because their C++
# compile takes far longer than their run, and the time it saves exceeds
# what the slower run costs (about a minute less for the tap controller)
COV_PLAIN_UNITS := tap_ctrl farrow_bank regs
COV_PLAIN_OPT    = OPT_FAST=-O0 OPT_GLOBAL=-O0

# ============================================================================
# Runs
# ============================================================================
# Every top-level test runs once, on the first case line that neither asks
# for a random start state nor fails for a known issue, so new tests join by
# themselves. The Array testbench is not built: its top holds no procedural
# code, so no line or branch point, and its units' Array configurations are
# elaborated by the unit testbenches.
COV_RUNS      := $(shell sed -e 's/\#.*//' $(COV_CASES) 2> /dev/null | awk -v known="$(COV_KNOWN)" ' \
                   BEGIN { while ((getline line < known) > 0) { split(line, word, " "); \
                                                                 skip[word[1]] = 1 } } \
                   NF == 2 && !chosen[$$1] && !skip[$$1 "." $$2] { chosen[$$1] = 1; \
                                                                   print $$1 "." $$2 }')

# Runs of the longest tests start first, so that none is left alone at the
# end, and the tap controller's build, the longest of the units, starts first
COV_LONG      := noise_power noise_bits random arith_ramp play_random host_stress reset_traffic
COV_ORDER      = $(foreach test,$(COV_LONG),$(filter $(test).%,$(COV_RUNS))) \
                 $(filter-out $(addsuffix .%,$(COV_LONG)),$(COV_RUNS))
COV_UNITS      = tap_ctrl $(filter-out tap_ctrl,$(UNITS))

COV_TARGETS    = $(addprefix cov-top-,$(COV_ORDER)) $(addprefix cov-unit-,$(COV_UNITS))

# Coverage runs that take a shorter length of their test with every check
# kept. The power figures come from the simulator's full-length runs, and a
# quarter of the length reaches the same lines, branches and cover points.
COV_ARGS_noise_power := +NOISE_CLOCKS=32768

# The pattern targets stay off .PHONY, where make would not search rules for
# them. They name no file, so they always run.
.PHONY: coverage cov-build-top

# ============================================================================
# Coverage target
# ============================================================================
# Every run is attempted and the data of the finished ones is merged and
# reported, but the target fails if any build, run or check failed.
coverage:
	@rm -rf $(COV_BUILD)
	@mkdir -p $(COV_BUILD)/data
	@start=$$(date +%s); status=0; \
	test -n "$(COV_RUNS)" || { echo "no top-level runs in $(COV_CASES)"; status=1; }; \
	$(MAKE) --no-print-directory -f $(COV_MAKEFILE) model-lib > $(COV_BUILD)/model.log 2>&1 \
	  || { tail -20 $(COV_BUILD)/model.log; status=1; }; \
	if [ $$status -eq 0 ]; then \
	  $(MAKE) --no-print-directory -f $(COV_MAKEFILE) -k $(COV_PARALLEL) $(COV_TARGETS) || status=1; \
	fi; \
	if ls $(COV_BUILD)/data/*.dat > /dev/null 2>&1; then \
	  $(COV_MERGE) --write $(COV_BUILD)/merged.dat $(COV_BUILD)/data/*.dat \
	    > $(COV_BUILD)/merge.log 2>&1 || { cat $(COV_BUILD)/merge.log; status=1; }; \
	  $(COV_MERGE) --annotate $(COV_BUILD)/annotated $(COV_BUILD)/merged.dat \
	    >> $(COV_BUILD)/merge.log 2>&1 || status=1; \
	  python3 dv/coverage/report.py $(COV_BUILD)/merged.dat --out $(COV_BUILD) \
	    --runs $(COV_BUILD)/data --sources $(COV_BUILD)/*/obj/*__ver.d \
	    --lists $(COV_LISTS) || status=1; \
	else \
	  echo "no coverage data was written"; status=1; \
	fi; \
	echo "coverage took $$(( $$(date +%s) - start )) s"; \
	exit $$status

# ============================================================================
# Top-level testbench
# ============================================================================
# The reference model is linked as the C library, because Verilator would
# compile its sources as C++.
cov-build-top:
	@mkdir -p $(COV_BUILD)/top $(COV_BUILD)/data
	@{ grep -v '\.c[[:space:]]*$$' $(COV_TOP_FILES); echo $(COV_COVER); } > $(COV_BUILD)/top/files.f
	@$(COV_VERILATOR) $(COV_FLAGS) --verilate-jobs $(COV_JOBS) --output-groups $(COV_JOBS) \
	  --top-module tb_duplex \
	  -f $(COV_BUILD)/top/files.f --Mdir $(COV_BUILD)/top/obj -o tb_duplex \
	  -LDFLAGS "-L$(COV_MODEL_LIB) -Wl,-rpath,$(COV_MODEL_LIB) -lhce_model" \
	  > $(COV_BUILD)/top/build.log 2>&1 || { tail -30 $(COV_BUILD)/top/build.log; exit 1; }
	@$(MAKE) -C $(COV_BUILD)/top/obj -f Vtb_duplex.mk $(COV_PARALLEL) \
	  >> $(COV_BUILD)/top/build.log 2>&1 || { tail -30 $(COV_BUILD)/top/build.log; exit 1; }
	@echo "coverage build tb_duplex done"

# A run passes with its TEST PASSED line and a clean exit, and a failed
# assertion ends the run with an error. The stem is <test>.<seed>.
cov-top-%: cov-build-top
	@test=$(word 1,$(subst ., ,$*)); log=$(COV_BUILD)/top/$*.log; \
	$(COV_BUILD)/top/obj/tb_duplex +verilator+seed+$(word 2,$(subst ., ,$*)) +TEST=$$test \
	  $(COV_ARGS_$(word 1,$(subst ., ,$*))) \
	  +verilator+coverage+file+$(COV_BUILD)/data/top.$*.dat > $$log 2>&1; \
	echo "exit $$?" >> $$log; \
	if grep -q "^TEST PASSED $$test$$" $$log && grep -q "^exit 0$$" $$log; then \
	  echo "coverage run top $* passed"; \
	else \
	  tail -20 $$log; echo "coverage run top $* FAILED"; exit 1; \
	fi

# ============================================================================
# Unit testbenches
# ============================================================================
# C sources of a unit list are compiled as C and linked as objects.
cov-build-unit-%:
	@mkdir -p $(COV_BUILD)/unit.$* $(COV_BUILD)/data
	@for source in $$(grep '\.c[[:space:]]*$$' dv/unit/$*/files.f); do \
	  $(COV_CC) $(COV_CFLAGS) -c -o $(COV_BUILD)/unit.$*/$$(basename $$source .c).o $$source \
	    || exit 1; \
	done
	@grep -v '\.c[[:space:]]*$$' dv/unit/$*/files.f > $(COV_BUILD)/unit.$*/files.f
	@$(COV_VERILATOR) $(COV_FLAGS) --verilate-jobs 2 --output-groups 2 --top-module tb_$* -f $(COV_BUILD)/unit.$*/files.f \
	  $$(ls $(CURDIR)/$(COV_BUILD)/unit.$*/*.o 2> /dev/null) --Mdir $(COV_BUILD)/unit.$*/obj \
	  -o tb_$* > $(COV_BUILD)/unit.$*/build.log 2>&1 \
	  || { tail -30 $(COV_BUILD)/unit.$*/build.log; exit 1; }
	@$(MAKE) -C $(COV_BUILD)/unit.$*/obj -f Vtb_$*.mk $(COV_PARALLEL) \
	  $(if $(filter $*,$(COV_PLAIN_UNITS)),$(COV_PLAIN_OPT)) \
	  >> $(COV_BUILD)/unit.$*/build.log 2>&1 || { tail -30 $(COV_BUILD)/unit.$*/build.log; exit 1; }
	@echo "coverage build tb_$* done"

cov-unit-%: cov-build-unit-%
	@log=$(COV_BUILD)/unit.$*/run.log; \
	$(COV_BUILD)/unit.$*/obj/tb_$* +verilator+seed+$(COV_SEED) \
	  +verilator+coverage+file+$(COV_BUILD)/data/unit.$*.dat > $$log 2>&1; \
	echo "exit $$?" >> $$log; \
	if grep -q "^TEST PASSED" $$log && grep -q "^exit 0$$" $$log; then \
	  echo "coverage run unit $* passed"; \
	else \
	  tail -20 $$log; echo "coverage run unit $* FAILED"; exit 1; \
	fi
