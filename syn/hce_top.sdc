# ============================================================================
# hce_top.sdc  Timing constraints of both builds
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
# Port budgets
# ----------------------------------------------------------------------------
# The logic outside takes 40 % of the period at every synchronous port. A
# negative minimum output delay is the hold time of the capturing register.
set axi_input_max        890
set axi_input_min        110
set axi_output_max       890
set axi_output_min       -50
set adc_input_max        890
set adc_input_min        110
set dac_output_max       890
set dac_output_min       -50
set trigger_input_max    890
set trigger_input_min    110
set irq_output_max       890
set irq_output_min       -50
set reset_input_max      890
set reset_input_min      110

set axi_inputs   [get_ports -filter "direction == input"  s_axi_*]
set axi_outputs  [get_ports -filter "direction == output" s_axi_*]
set adc_inputs   [get_ports adc_*]
set dac_outputs  [get_ports dac_*]

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
set_input_delay -clock clk -max $axi_input_max     $axi_inputs
set_input_delay -clock clk -min $axi_input_min     $axi_inputs
set_input_delay -clock clk -max $adc_input_max     $adc_inputs
set_input_delay -clock clk -min $adc_input_min     $adc_inputs
set_input_delay -clock clk -max $trigger_input_max [get_ports trigger]
set_input_delay -clock clk -min $trigger_input_min [get_ports trigger]
set_input_delay -clock clk -max $reset_input_max   [get_ports rst_n]
set_input_delay -clock clk -min $reset_input_min   [get_ports rst_n]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------
set_output_delay -clock clk -max $axi_output_max $axi_outputs
set_output_delay -clock clk -min $axi_output_min $axi_outputs
set_output_delay -clock clk -max $dac_output_max $dac_outputs
set_output_delay -clock clk -min $dac_output_min $dac_outputs
set_output_delay -clock clk -max $irq_output_max [get_ports irq]
set_output_delay -clock clk -min $irq_output_min [get_ports irq]

set_load 4 [all_outputs]

# ----------------------------------------------------------------------------
# Design rules
# ----------------------------------------------------------------------------
# The slew limit of the ASAP7 libraries, set on the design so that synthesis
# buffers wide nets as layout will instead of leaving them to it.
set_max_transition 320 [current_design]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# rst_n asserts asynchronously and only reaches the two flops of the reset
# synchronizer, whose deassertion is retimed to clk. No path from the port is
# timed.
set_false_path -from [get_ports rst_n]

# The synchronized reset is one unbuffered net to the reset pin of every
# register until layout builds its tree, so its delay before placement means
# nothing. The exception names the output pin of the reset synchronizer,
# which stays a module of its own, because an exception through the top-level
# net is lost inside the units of a hierarchical netlist. Remove it to time recovery and the few
# data paths that read the reset once the reset tree is built.
set_false_path -through [get_pins u_reset_sync/rst_sync_n]

# trigger is asynchronous to clk and enters a two-flop synchronizer, which
# absorbs its metastability. Its edge is taken at whichever clock sees it.
set_false_path -from [get_ports trigger]
