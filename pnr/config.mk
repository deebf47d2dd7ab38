# ============================================================================
# config.mk  Layout of one unit on ASAP7 at 450 MHz
# ============================================================================

# PNR_UNIT names the unit, PNR_NETLIST its synthesized netlist and PNR_ROOT
# the repository.
include $(PNR_ROOT)/pnr/units.mk

export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_TOP_$(PNR_UNIT))
export DESIGN_NICKNAME     = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES       = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_ROOT)/syn/hce_unit.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
PNR_MACROS                 = $(PNR_MACROS_$(PNR_UNIT))
export ADDITIONAL_LEFS     = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export MACRO_PLACE_HALO    = 6 6
export GDS_ALLOW_EMPTY     = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION    = $(PNR_UTIL_$(PNR_UNIT))
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.60

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
export SETUP_SLACK_MARGIN  = $(PNR_SETUP_MARGIN_$(PNR_UNIT))
export HOLD_SLACK_MARGIN   = $(PNR_HOLD_MARGIN_$(PNR_UNIT))

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------
export POST_MACRO_PLACE_TCL  = $(PNR_ROOT)/pnr/place_macros.tcl
export PRE_CTS_TCL           = $(PNR_ROOT)/pnr/time_reset.tcl
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/pnr/signoff.tcl
