# ============================================================================
# time_reset.tcl  Timing of the reset tree from clock tree synthesis on
# ============================================================================

# The reset input is false-pathed in the SDC because its net has no buffers
# before placement. Placement has built its tree by now, so the exception is
# taken back here, and the SDC written after clock tree synthesis, which every
# later step reads, times recovery and removal.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
  puts "time_reset: exception on rst_n removed"
}
