# ============================================================================
# hce_unit.sdc  Timing constraints of one unit synthesized alone
# ============================================================================

# Times are in ps and loads in fF, the units of the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period        2222
set uncertainty_setup    100
set uncertainty_hold      30

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $uncertainty_setup [get_clocks clk]
set_clock_uncertainty -hold  $uncertainty_hold  [get_clocks clk]

# ----------------------------------------------------------------------------
# Unit borders
# ----------------------------------------------------------------------------
# Units drive each other from registers, so a border input arrives after a
# clock-to-output delay and some wire, and a border output must leave time
# for a little logic in the next unit.
set border_input_max     250
set border_input_min      50
set border_output_max    400
set border_output_min    -50


set_input_delay  -clock clk -max $border_input_max  [all_inputs -no_clocks]
set_input_delay  -clock clk -min $border_input_min  [all_inputs -no_clocks]
set_output_delay -clock clk -max $border_output_max [all_outputs]
set_output_delay -clock clk -min $border_output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

set_max_transition 320 [current_design]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# A unit takes the synchronized reset as an input. Its net is unbuffered until
# placement builds the reset tree, so it is not timed here. The layout takes
# this exception back after placement, so that recovery and removal are timed
# at sign-off. Units without a reset input skip it.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
    set_false_path -from $reset_ports
}
