# ============================================================================
# units.mk  Units laid out, their tops and layout settings
# ============================================================================

# The combiner, noise source and registers with the sequencer are laid out
# whole. The tap controller, delay memory and Farrow bank are far past the
# size that one run handles, so one of their repeated slices is laid out.
# The tap slice is laid out for both builds, with one output (Duplex) and two
# (Array).
PNR_UNITS               := regs_seq tap_slice tap_slice_array delay farrow_lane combiner noise

# ----------------------------------------------------------------------------
# Top module, its parameters, reset input, macros and core utilization in
# percent
# ----------------------------------------------------------------------------
PNR_TOP_regs_seq        := hce_host
PNR_RESET_regs_seq      := rst_n
PNR_MACROS_regs_seq     := fakeregfile_128x64
PNR_UTIL_regs_seq       := 30

PNR_TOP_tap_slice       := hce_pnr_tap_slice
PNR_RESET_tap_slice     := rst_n
PNR_MACROS_tap_slice    :=
PNR_UTIL_tap_slice      := 50

# The Array build reads the same tap sources as the Duplex build, so
# pnr/units.f serves both slices.
PNR_TOP_tap_slice_array    := hce_pnr_tap_slice
PNR_PARAMS_tap_slice_array := OUTPUTS=2
PNR_RESET_tap_slice_array  := rst_n
PNR_MACROS_tap_slice_array :=
PNR_UTIL_tap_slice_array   := 50

PNR_TOP_delay           := hce_pnr_delay
PNR_RESET_delay         := rst_n
PNR_MACROS_delay        := fakeregfile_128x64
PNR_UTIL_delay          := 25

# The two-input Farrow lane has 6240 pins, which at 30 % utilization exceed
# the 5184 pin positions of the die edge. At 20 % the die is large enough.
PNR_TOP_farrow_lane     := hce_pnr_farrow_lane
PNR_RESET_farrow_lane   :=
PNR_MACROS_farrow_lane  :=
PNR_UTIL_farrow_lane    := 20

PNR_TOP_noise           := hce_noise
PNR_RESET_noise         := rst_n
PNR_MACROS_noise        :=
PNR_UTIL_noise          := 50

PNR_TOP_combiner        := hce_combiner
PNR_RESET_combiner      := rst_n
PNR_MACROS_combiner     :=
PNR_UTIL_combiner       := 50

# Repair margins in ps. Without them the combiner met timing after global
# routing and missed setup by 34 ps and hold by 5 ps after detailed routing.
PNR_SETUP_MARGIN_combiner := 40
PNR_HOLD_MARGIN_combiner  := 15
