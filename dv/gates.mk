# ============================================================================
# gates.mk  Top-level test of the synthesized duplex netlist
# ============================================================================

# The netlist of `make synth` runs from unknown values with the ASAP7 cell
# models. The port checkers fail the run if an AXI valid or ready, irq or a
# DAC output is unknown once reset is released.
GATE_BUILD    = $(BUILD)/gates
GATE_FILES    = dv/tb/files_duplex_gates.f
GATE_NETLIST ?= $(BUILD)/synth/$(DUPLEX_TOP)/$(DUPLEX_TOP).v
GATE_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: gate-%

gate-%:
	@test -f $(GATE_NETLIST) || (echo "gates: no netlist at $(GATE_NETLIST), run make synth"; exit 1)
	@test $(words $(GATE_CELLS)) -gt 1 || (echo "gates: no cell models under FLOW_HOME"; exit 1)
	@mkdir -p $(GATE_BUILD)
	@$(SIM) $(SIM_GATE_OPTIONS) -f $(GATE_FILES) $(GATE_NETLIST) $(GATE_CELLS) --top $(TOP_BENCH) \
	  $(call SIM_SEED,1) $(SIM_DEFINES) +TEST=$* > $(GATE_BUILD)/$*.log 2>&1; \
	  echo "simulator exit $$?" >> $(GATE_BUILD)/$*.log
	@grep -q "^TEST PASSED $*$$" $(GATE_BUILD)/$*.log && grep -q "^simulator exit 0$$" $(GATE_BUILD)/$*.log \
	  || (tail -20 $(GATE_BUILD)/$*.log; exit 1)
	@echo "gates $* passed"
