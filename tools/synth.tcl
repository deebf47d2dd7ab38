# ============================================================================
# synth.tcl  Full-size synthesis with per-unit timing reports
# ============================================================================

array set option $argv
set out $option(-out)
set top $option(-top)

# ----------------------------------------------------------------------------
# Libraries and technology
# ----------------------------------------------------------------------------
set_thread_count $option(-threads)

# The first library sets the time unit, so the macro libraries come last
foreach library $option(-libs) {
    read_liberty $library
}
read_lef -tech $option(-tech_lef)
foreach lef $option(-lefs) {
    read_lef -library $lef
}

set_dont_use $option(-dont_use)
set_tie_cells -high $option(-tie_high) -low $option(-tie_low)

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
# A -f line reads a nested list, whose paths are relative to the repository
# root like those of the outer list. Each file and folder is taken once.
proc read_file_list {path {parents {}}} {
    if {[lsearch -exact $parents $path] >= 0} {
        error "file list $path includes itself"
    }
    if {![file readable $path]} {
        error "file list $path is missing"
    }
    set channel [open $path r]
    set text [read $channel]
    close $channel

    set includes {}
    set files {}
    foreach line [split $text "\n"] {
        regsub {//.*$} $line {} line
        set line [string trim $line]
        if {$line eq ""} {
            continue
        }
        if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
            lassign [read_file_list $nested [concat $parents [list $path]]] inner_includes inner_files
            lappend includes {*}$inner_includes
            lappend files {*}$inner_files
        } elseif {[string match +incdir+* $line]} {
            foreach folder [lrange [split $line +] 2 end] {
                if {$folder ne ""} {
                    lappend includes $folder
                }
            }
        } elseif {[string match {[-+]*} $line]} {
            error "$path: option not handled in a file list: $line"
        } else {
            lappend files $line
        }
    }
    return [list $includes $files]
}

lassign [read_file_list $option(-files)] folders files
set includes {}
foreach folder $folders {
    if {[lsearch -exact $includes $folder] < 0} {
        lappend includes -include $folder
    }
}
set sources {}
foreach file $files {
    if {[lsearch -exact $sources $file] < 0} {
        lappend sources $file
    }
}
read_rtl -top $top {*}$includes {*}$sources
set_reset_inputs $option(-reset)

# Each unit is built where it stands but keeps its borders, so that cells,
# area and endpoints can be counted per unit
if {[llength $option(-units)] > 0} {
    set_keep_hierarchy -in_place $option(-units)
}

# Registers keep their polarity for the equivalence check
set_design_rules -same_polarity

read_sdc $option(-sdc)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
synthesize -effort $option(-effort)
write_netlist $out/$top.v

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
report_results    > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate   > $out/layout_estimate.txt
report_checks -path_count 100000000 -format end > $out/endpoints.txt

# Cells of each top-level instance, by the first level of their names
foreach cell [get_cells *] {
    set name [get_full_name $cell]
    set slash [string first / $name]
    set instance [expr {$slash > 0 ? [string range $name 0 $slash-1] : $top}]
    if {![info exists unit_cells($instance)]} {
        set unit_cells($instance) 0
        set unit_area($instance) 0.0
    }
    incr unit_cells($instance)
    set unit_area($instance) [expr {$unit_area($instance) + [get_property $cell area]}]
}

set channel [open $out/units.txt w]
foreach instance [lsort [array names unit_cells]] {
    puts $channel [format "%s %d %.3f" $instance $unit_cells($instance) $unit_area($instance)]
}
close $channel

# ----------------------------------------------------------------------------
# Full paths
# ----------------------------------------------------------------------------
# One path is reported for the worst endpoint of each unit and for the worst
# endpoint of each failing family. A family is a start and end pair with
# every bit and generate index taken out.

# A pin name has one slash more than its cell, so only names with two or
# more slashes lie inside a unit. A path to an output port belongs to the
# unit that starts it.
proc unit_of {end start top} {
    foreach name [list $end $start] {
        set parts [split $name /]
        if {[llength $parts] > 2} {
            return [lindex $parts 0]
        }
        if {[llength $parts] == 2} {
            return $top
        }
    }
    return $top
}

set family_limit $option(-family_limit)
set channel [open $out/endpoints.txt r]
set pins {}
set family_count 0
while {[gets $channel line] >= 0} {
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
        continue
    }
    set unit [unit_of $end $start $top]
    regsub -all {\[[0-9]+\]} "$start $end" {[*]} family
    set wanted 0
    if {![info exists unit_seen($unit)]} {
        set unit_seen($unit) 1
        set wanted 1
    }
    if {$slack < 0 && ![info exists family_seen($family)] && $family_count < $family_limit} {
        set family_seen($family) 1
        incr family_count
        set wanted 1
    }
    if {$wanted} {
        lappend pins $end
    }
}
close $channel

if {[llength $pins] > 0} {
    report_checks -to $pins -path_count [llength $pins] > $out/paths.txt
}
