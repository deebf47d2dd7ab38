# ============================================================================
# pnr.mk  Unit synthesis, layout, equivalence check and report
# ============================================================================

include pnr/units.mk

PNR_BUILD     = $(BUILD)/pnr
PNR_CORES    ?= 3
PNR_SOURCES  := pnr/units.f
PNR_SDC      := syn/hce_unit.sdc
PNR_ROUTER   ?= $(shell command -v laypnr)
PNR_EQ_WALL  ?= 1800

# Gate-level runs: cell delays and timing checks off, two threads
SIM_GATE_OPTIONS ?= -nospecify --threads 2

include dv/gates.mk

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

# Every unit runs, and the report fails if any unit missed a check
pnr:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-run-$$unit || echo "pnr: $$unit did not finish"; \
	done
	python3 pnr/report.py $(addprefix $(PNR_BUILD)/,$(PNR_UNITS))

# A static pattern, because make finds no pattern rule for a phony target
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: pnr-run-%
	python3 pnr/report.py $(PNR_BUILD)/$*

# ----------------------------------------------------------------------------
# One unit
# ----------------------------------------------------------------------------
# $(1) unit. The macro Liberty files come last, as in the full synthesis.
# Parameters of the top reach the synthesis and the reference alike.
pnr_top     = $(PNR_TOP_$(1))
pnr_params  = $(addprefix -G ,$(PNR_PARAMS_$(1)))
pnr_macros  = $(PNR_MACROS_$(1))
pnr_libs    = $(ASAP7_LIBS) $(addprefix $(ASAP7_NLDM)/,$(addsuffix .lib,$(call pnr_macros,$(1))))
pnr_lefs    = $(ASAP7_TECH_LEF) $(ASAP7_CELL_LEF) \
              $(addprefix $(ASAP7_DIR)/lef/,$(addsuffix .lef,$(call pnr_macros,$(1))))
pnr_boxes   = $(if $(call pnr_macros,$(1)),-f $(MODELS_F) $(addprefix --blackbox ,$(call pnr_macros,$(1))))

pnr-run-%:
	@test -n "$(FLOW_HOME)" || (echo "pnr: FLOW_HOME is not set"; exit 1)
	@test -n "$(PNR_ROUTER)" || (echo "pnr: the router is not installed"; exit 1)
	@test -n "$(call pnr_top,$*)" || (echo "pnr: $* is not in pnr/units.mk"; exit 1)
	rm -rf $(PNR_BUILD)/$*
	mkdir -p $(PNR_BUILD)/$*/synth $(PNR_BUILD)/$*/eq/in
	@# Synthesis at the slow corner, with the stages that guide the checker
	TMPDIR=/tmp gatesyn --top $(call pnr_top,$*) $(call pnr_params,$*) \
	  $(addprefix --lib ,$(call pnr_libs,$*)) $(addprefix --lef ,$(call pnr_lefs,$*)) \
	  --sdc $(PNR_SDC) --same-polarity $(addprefix --reset ,$(PNR_RESET_$*)) \
	  $(addprefix --dont-use ,$(ASAP7_DONT_USE)) \
	  --tie-cells $(ASAP7_TIE_LOW) $(ASAP7_TIE_HIGH) \
	  --threads $(PNR_CORES) --stages $(PNR_BUILD)/$*/eq/in/stages \
	  -o $(PNR_BUILD)/$*/synth/$*.v -f $(PNR_SOURCES) \
	  > $(PNR_BUILD)/$*/synth/synth.log 2>&1 || (tail -20 $(PNR_BUILD)/$*/synth/synth.log; exit 1)
	@if grep -q 'SDC-002' $(PNR_BUILD)/$*/synth/synth.log; then \
	  grep 'SDC-002' $(PNR_BUILD)/$*/synth/synth.log; echo "pnr: a constraint was not applied"; exit 1; \
	fi
	@# Layout by the stock flow scripts, with the router in place of OpenROAD
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/pnr/config.mk PNR_ROOT=$(CURDIR) PNR_UNIT=$* \
	  PNR_NETLIST=$(CURDIR)/$(PNR_BUILD)/$*/synth/$*.v \
	  WORK_HOME=$(CURDIR)/$(PNR_BUILD)/$*/flow OPENROAD_EXE=$(PNR_ROUTER) \
	  NUM_CORES=$(PNR_CORES) finish > $(PNR_BUILD)/$*/flow.log 2>&1 \
	  || (tail -30 $(PNR_BUILD)/$*/flow.log; exit 1)
	@# Equivalence of the routed netlist with the RTL
	cp $(PNR_BUILD)/$*/flow/results/asap7/$*/base/6_final.v $(PNR_BUILD)/$*/eq/in/routed.v
	TMPDIR=/tmp gatesyn ref --top $(call pnr_top,$*) $(call pnr_params,$*) \
	  $(addprefix --lib ,$(call pnr_libs,$*)) \
	  $(call pnr_boxes,$*) --findings $(PNR_BUILD)/$*/eq/in/findings.txt \
	  -o $(PNR_BUILD)/$*/eq/in/ref.v -f $(PNR_SOURCES) \
	  > $(PNR_BUILD)/$*/eq/ref.log 2>&1 || (tail -20 $(PNR_BUILD)/$*/eq/ref.log; exit 1)
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(call pnr_top,$*)'"; \
	   echo "verilog_design2_top: '$(call pnr_top,$*)'"; \
	   echo "liberty_files: [$$(echo $(call pnr_libs,$*) | sed 's/ /, /g')]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "hints: ['in/stages']"; \
	   echo "threads: $(PNR_CORES)"; \
	   echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	   echo "report_json: eqcheck.json"; \
	   echo "log_file: eqcheck.log"; \
	 } > $(PNR_BUILD)/$*/eq/job.yaml
	@# The checker refuses linked paths, so it runs in the real folder
	cd $$(realpath $(PNR_BUILD)/$*/eq) && { eqcheck --config job.yaml > eqcheck.out 2>&1; \
	  echo "equivalence exit $$?" > result.txt; }
	@cat $(PNR_BUILD)/$*/eq/result.txt
