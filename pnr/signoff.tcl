# ============================================================================
# signoff.tcl : routing, DRC and two-corner timing of the final layout
# ============================================================================
# Reads PNR_RESULTS and PNR_REPORTS (the flow's results and reports folders),
# PNR_CORNER_LIBS (corner names and Liberty files, in pairs) and PNR_REPORT.
# A missing input or a failed check ends the run with exit 1.

set results $::env(PNR_RESULTS)
set reports $::env(PNR_REPORTS)
set report  $::env(PNR_REPORT)
set corners [dict keys $::env(PNR_CORNER_LIBS)]
set failed  0
set lines   {}

proc note {name value} {
    lappend ::lines [format "%-34s %s" $name $value]
}

proc fail {reason} {
    note "FAIL" $reason
    set ::failed 1
}

foreach file [list $results/6_final.odb $results/6_final.sdc $results/6_final.spef \
                  $reports/5_route_drc.rpt] {
    if {![file exists $file]} {
        puts "signoff: missing $file"
        exit 1
    }
}

# ----------------------------------------------------------------------------
# Design and libraries
# ----------------------------------------------------------------------------
define_corners {*}$corners
dict for {corner libs} $::env(PNR_CORNER_LIBS) {
    foreach lib $libs {
        read_liberty -corner $corner $lib
    }
}

read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

set block [ord::get_db_block]

# ----------------------------------------------------------------------------
# Cells and area, without fill, taps and decaps
# ----------------------------------------------------------------------------
set cells 0
set area  0.0
set dbu   [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[regexp {^(FILLER|TAPCELL|DECAP)} [$master getName]]} {
        continue
    }
    incr cells
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
note "Cells (no fill or taps)" $cells
note "Cell area (um2)" [format %.1f $area]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
set signal_nets 0
set unrouted    0
foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
        continue
    }
    if {[$net getITermCount] + [$net getBTermCount] < 2} {
        continue
    }
    incr signal_nets
    if {[$net getWire] eq "NULL"} {
        incr unrouted
    }
}
note "Signal nets" $signal_nets
note "Unrouted nets" $unrouted
if {$signal_nets == 0 || $unrouted != 0} {
    fail "unrouted nets"
}

# A report that holds lines but no violation entry is a format not understood
proc count_violations {file} {
    set count 0
    set other 0
    set in [open $file r]
    foreach line [split [read $in] "\n"] {
        if {[string match "violation type:*" [string trim $line]]} {
            incr count
        } elseif {[string trim $line] ne ""} {
            incr other
        }
    }
    close $in
    if {$count == 0 && $other != 0} {
        return -1
    }
    return $count
}

set router_drc [count_violations $reports/5_route_drc.rpt]
note "Router DRC violations" $router_drc
if {$router_drc != 0} {
    fail "router DRC violations"
}

set drc_file [file join [file dirname $report] drc.rpt]
drt::check_drc -output_file $drc_file
set drc_count [count_violations $drc_file]
note "DRC violations, final check" $drc_count
if {$drc_count != 0} {
    fail "DRC violations"
}

set antenna_nets [check_antennas]
note "Antenna violations" $antenna_nets
if {$antenna_nets != 0} {
    fail "antenna violations"
}

# ----------------------------------------------------------------------------
# Timing at each corner
# ----------------------------------------------------------------------------
foreach corner $corners {
    set setup [worst_slack -max -corner $corner]
    set hold  [worst_slack -min -corner $corner]
    note "Worst setup slack $corner (ps)" [format %.1f $setup]
    note "Worst hold slack $corner (ps)"  [format %.1f $hold]
    if {$setup < 0} {
        fail "setup at $corner"
    }
    if {$hold < 0} {
        fail "hold at $corner"
    }
}

# The reset must be timed again after placement
set reset_paths [find_timing_paths -from [get_ports rst] -path_delay min_max]
note "Timed paths from rst" [llength $reset_paths]
if {[llength $reset_paths] == 0} {
    fail "reset input not timed"
}

report_checks -from [get_ports rst] -path_delay max -corner [lindex $corners 0]
report_checks -path_delay max -corner [lindex $corners 0] -group_path_count 5
report_checks -path_delay min -corner [lindex $corners end] -group_path_count 5

# ----------------------------------------------------------------------------
# Port hold at BC with the port clock at the BC tree
# ----------------------------------------------------------------------------
# The SDC gives the port clock the WC insertion delay at both corners, which
# makes input hold at BC optimistic. The port paths are timed again at the
# last corner with the port clock moved to the middle of that corner's own
# insertion delay.
set hold_corner [lindex $corners end]
set port_clock  [get_clocks -quiet clk_ports]
with_output_to_variable latency_text {
    report_clock_latency -clocks clk -corner $hold_corner -digits 1
}
set tree_latency ""
foreach line [split $latency_text "\n"] {
    if {[regexp {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency\s*$} $line -> earliest latest]} {
        set tree_latency [expr {($earliest + $latest) / 2.0}]
        break
    }
}

set port_paths {}
if {$port_clock ne "" && $tree_latency ne ""} {
    set_clock_latency -source $tree_latency $port_clock
    set port_paths [concat \
        [find_timing_paths -path_delay min -corner $hold_corner -from [all_inputs]] \
        [find_timing_paths -path_delay min -corner $hold_corner -to [all_outputs]]]
}
if {[llength $port_paths] == 0} {
    fail "port hold at $hold_corner not timed at its tree latency"
} else {
    set port_hold [get_property [lindex $port_paths 0] slack]
    foreach path $port_paths {
        set port_hold [expr {min($port_hold, [get_property $path slack])}]
    }
    note "Clock latency $hold_corner (ps)" [format %.1f $tree_latency]
    note "Worst port hold slack $hold_corner (ps)" [format %.1f $port_hold]
    if {$port_hold < 0} {
        fail "port hold at $hold_corner with the port clock at its tree latency"
    }
    report_checks -path_delay min -corner $hold_corner -from [all_inputs]
}

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
set out [open $report w]
puts $out [join $lines "\n"]
close $out
puts [join $lines "\n"]

if {$failed} {
    exit 1
}
