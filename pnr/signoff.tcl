# ============================================================================
# signoff.tcl  Slack per corner, reset timing and routed nets
# ============================================================================

set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]

# ----------------------------------------------------------------------------
# Worst and total negative slack per corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts $signoff [format "slack %s %s worst %.1f total %.1f" $corner $check \
      [worst_slack $side -corner $corner] \
      [total_negative_slack $side -corner $corner]]
  }
}

# ----------------------------------------------------------------------------
# Recovery and removal at the asynchronous reset pins
# ----------------------------------------------------------------------------
# A unit without a reset input reports none. One with it must show timed
# paths at both corners.
set reset_ports [get_ports -quiet rst_n]
set async_pins [all_registers -async_pins]
if {[llength $reset_ports] > 0} {
  foreach corner $::env(CORNERS) {
    foreach {check delay} {recovery max removal min} {
      set ends [find_timing_paths -from $reset_ports -to $async_pins \
                  -path_delay $delay -corner $corner -group_path_count 1]
      if {[llength $ends] == 0} {
        puts $signoff "reset $corner $check untimed"
      } else {
        puts $signoff [format "reset %s %s worst %.1f" $corner $check \
          [get_property [lindex $ends 0] slack]]
      }
    }
  }
} else {
  puts $signoff "reset none"
}

# ----------------------------------------------------------------------------
# Routed nets
# ----------------------------------------------------------------------------
# A signal net with two or more pins needs a wire.
set nets 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $signoff "nets $nets routed $routed"

# ----------------------------------------------------------------------------
# Cells
# ----------------------------------------------------------------------------
# Fillers, taps and end caps are left out of the count.
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set type [[$inst getMaster] getType]
  if {[string match BLOCK* $type]} {
    incr macros
  } elseif {$type in {CORE CORE_TIEHIGH CORE_TIELOW}} {
    incr cells
  }
}
puts $signoff "cells $cells macros $macros"

close $signoff
puts "signoff: wrote $signoff_file"
