# ============================================================================
# synth.mk  Full-size synthesis and timing of either build or one unit
# ============================================================================

# SYNTH_BUILD selects the build (DUPLEX, ARRAY, or CIR for the CIR
# accumulator). A unit is synthesized alone by naming its top, a file list and
# syn/hce_unit.sdc, with the modules inside it to keep in SYNTH_UNITS.
SYNTH_BUILD    ?= DUPLEX
SYNTH_TOP      ?= $($(SYNTH_BUILD)_TOP)
SYNTH_F        ?= $($(SYNTH_BUILD)_F)
SYNTH_DIR       = $(BUILD)/synth/$(SYNTH_TOP)
SYNTH_SDC      ?= $(if $(filter CIR,$(SYNTH_BUILD)),syn/hce_cir.sdc,syn/hce_top.sdc)
SYNTH_RESET    ?= rst_n
SYNTH_THREADS  ?= $(JOBS)
SYNTH_FAMILIES ?= 200

# Timing-driven effort: the default effort builds wide adds as ripple chains
SYNTH_EFFORT   ?= high

# Top-level units, each kept whole for per-unit counts and slack
EMULATOR_UNITS := hce_reset_sync hce_host hce_tap_ctrl hce_delay_mem hce_noise \
                  hce_farrow_bank hce_combiner
CIR_UNITS_KEPT := hce_reset_sync hce_cir_regs hce_cir_ctrl hce_cir_accum hce_cir_corr \
                  hce_cir_mem hce_cir_detect hce_cir_stamp
SYNTH_UNITS    ?= $(if $(filter CIR,$(SYNTH_BUILD)),$(CIR_UNITS_KEPT),$(EMULATOR_UNITS))

# ----------------------------------------------------------------------------
# ASAP7 slow corner
# ----------------------------------------------------------------------------
ASAP7_DIR      := $(FLOW_HOME)/platforms/asap7
ASAP7_NLDM     := $(ASAP7_DIR)/lib/NLDM
ASAP7_LIBS     := $(ASAP7_NLDM)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_NLDM)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(ASAP7_NLDM)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(ASAP7_NLDM)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_TECH_LEF := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef
ASAP7_CELL_LEF := $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
ASAP7_TIE_HIGH := TIEHIx1_ASAP7_75t_R H
ASAP7_TIE_LOW  := TIELOx1_ASAP7_75t_R L

# The macro Liberty files come last, because the first library sets the
# time unit and theirs is ns
SYNTH_MACRO_LIBS = $(addprefix $(ASAP7_NLDM)/,$(addsuffix .lib,$(MACROS)))
SYNTH_MACRO_LEFS = $(addprefix $(ASAP7_DIR)/lef/,$(addsuffix .lef,$(MACROS)))

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
SYNTH_LOG = $(SYNTH_DIR)/synth.log

synth:
	@test -n "$(FLOW_HOME)" || (echo "synth: FLOW_HOME is not set"; exit 1)
	@test -n "$(MACROS)" || (echo "synth: no macro models in $(MODELS_F)"; exit 1)
	@for file in $(ASAP7_LIBS) $(SYNTH_MACRO_LIBS) $(ASAP7_TECH_LEF) \
	    $(ASAP7_CELL_LEF) $(SYNTH_MACRO_LEFS); do \
	  test -f $$file || { echo "synth: $$file is missing"; exit 1; }; \
	done
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	TMPDIR=/tmp gatesyn tools/synth.tcl \
	  -top $(SYNTH_TOP) -files $(SYNTH_F) -sdc $(SYNTH_SDC) -out $(SYNTH_DIR) \
	  -reset $(SYNTH_RESET) -effort $(SYNTH_EFFORT) -threads $(SYNTH_THREADS) -units "$(SYNTH_UNITS)" \
	  -libs "$(ASAP7_LIBS) $(SYNTH_MACRO_LIBS)" \
	  -tech_lef $(ASAP7_TECH_LEF) -lefs "$(ASAP7_CELL_LEF) $(SYNTH_MACRO_LEFS)" \
	  -dont_use "$(ASAP7_DONT_USE)" \
	  -tie_high "$(ASAP7_TIE_HIGH)" -tie_low "$(ASAP7_TIE_LOW)" \
	  -family_limit $(SYNTH_FAMILIES) \
	  > $(SYNTH_LOG) 2>&1 || (tail -40 $(SYNTH_LOG); exit 1)
	@# A constraint that failed is only a warning to the tool
	@if grep -q 'SDC-002' $(SYNTH_LOG); then \
	  grep 'SDC-002' $(SYNTH_LOG); echo "synth: a constraint was not applied"; exit 1; \
	fi
	@# Clock slack by the tool's layout estimate, from its result note
	@line=$$(grep '\[FLOW-040\]' $(SYNTH_LOG) | tail -1); \
	period=$$(echo "$$line" | sed -n 's/.*the clock of \([0-9.]*\) ps is .*/\1/p'); \
	missed=$$(echo "$$line" | sed -n 's/.* is missed by \([0-9.]*\) ps.*/\1/p'); \
	spare=$$(echo "$$line" | sed -n 's/.* is met with \([0-9.]*\) ps to spare.*/\1/p'); \
	if [ -n "$$missed" ]; then slack=-$$missed; else slack=$$spare; fi; \
	if [ -z "$$period" ] || [ -z "$$slack" ]; then \
	  echo "synth: no clock slack in $(SYNTH_LOG)"; exit 1; \
	fi; \
	if grep -q '\[FLOW-042\]' $(SYNTH_LOG); then relaxed=yes; else relaxed=no; fi; \
	printf 'period %s\nslack %s\nrelaxed %s\n' $$period $$slack $$relaxed \
	  > $(SYNTH_DIR)/clock_estimate.txt
	python3 syn/summary.py --top $(SYNTH_TOP) $(if $(strip $(SYNTH_UNITS)),,--flat) $(SYNTH_DIR)
