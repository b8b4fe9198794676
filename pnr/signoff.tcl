# ============================================================================
# signoff.tcl : routing, DRC, port delays and two-corner timing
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

proc finish {} {
    set out [open $::report w]
    puts $out [join $::lines "\n"]
    close $out
    puts [join $::lines "\n"]
    exit $::failed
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
# Liberty cell of every master at each corner
# ----------------------------------------------------------------------------
# The timer leaves every path through an instance without a Liberty cell
# untimed, and says nothing. Only a master with power and ground pins alone
# (fill, tap and decap cells) may lack one, because it has no arc to time.
proc physical_only {master} {
    foreach term [$master getMTerms] {
        if {[$term getSigType] ni {POWER GROUND}} {
            return 0
        }
    }
    return 1
}

set corner_libs [dict create]
dict for {corner files} $::env(PNR_CORNER_LIBS) {
    set paths [lmap file $files {file normalize $file}]
    dict set corner_libs $corner {}
    foreach lib [get_libs *] {
        if {[file normalize [get_property $lib filename]] in $paths} {
            dict lappend corner_libs $corner $lib
        }
    }
}

set masters     [dict create]
set master_uses [dict create]
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set name   [$master getName]
    if {![dict exists $masters $name]} {
        dict set masters $name $master
    }
    dict lappend master_uses $name [$inst getName]
}

set physical_cells 0
set unmapped       0
foreach name [lsort [dict keys $masters]] {
    set uses [dict get $master_uses $name]
    if {[physical_only [dict get $masters $name]]} {
        incr physical_cells [llength $uses]
        continue
    }
    set missing {}
    foreach corner $corners {
        set found 0
        foreach lib [dict get $corner_libs $corner] {
            if {[$lib find_liberty_cell $name] ne "NULL"} {
                set found 1
                break
            }
        }
        if {!$found} {
            lappend missing $corner
        }
    }
    if {[llength $missing] == 0} {
        continue
    }
    incr unmapped
    foreach inst [lrange $uses 0 9] {
        puts "signoff: instance $inst has master $name, with no Liberty cell at [join $missing { and }]"
    }
    if {[llength $uses] > 10} {
        puts "signoff: [expr {[llength $uses] - 10}] more instances of master $name"
    }
    fail "no Liberty cell for $name at [join $missing { and }] ([llength $uses] instances, [lindex $uses 0] first)"
}
note "Cells without signal pins" $physical_cells
note "Masters without Liberty cells" $unmapped

# Timing figures would leave out every path through such a cell
if {$unmapped != 0} {
    finish
}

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
# Port delays of the final SDC
# ----------------------------------------------------------------------------
# Every data input and every output must carry a minimum and a maximum delay
# on clk, counted from the clock pin of one register. A port delay line of
# another form is not understood and fails.
set port_delay  [dict create]
set references  {}
set sdc_in      [open $results/6_final.sdc r]
foreach line [split [read $sdc_in] "\n"] {
    if {![regexp {^set_(input|output)_delay } $line]} {
        continue
    }
    if {![regexp {^set_(input|output)_delay ([-0-9.]+) -clock \[get_clocks \{clk\}\]( -min| -max)? -add_delay -reference_pin \[get_pins \{([^\}]+)\}\] \[get_ports \{([^\}]+)\}\]$} \
              $line -> direction value bound reference port]} {
        fail "port delay not understood: $line"
        continue
    }
    set bounds [expr {$bound eq "" ? {min max} : [string trim $bound " -"]}]
    foreach bound $bounds {
        dict set port_delay $direction $port $bound $value
    }
    if {$reference ni $references} {
        lappend references $reference
    }
}
close $sdc_in

proc ports_missing_delays {direction ports} {
    set missing 0
    foreach port $ports {
        foreach bound {min max} {
            if {![dict exists $::port_delay $direction $port $bound]} {
                incr missing
                break
            }
        }
    }
    return $missing
}

set data_inputs    {}
foreach port [all_inputs] {
    if {[get_full_name $port] ne "clk"} {
        lappend data_inputs [get_full_name $port]
    }
}
set outputs        {}
foreach port [all_outputs] {
    lappend outputs [get_full_name $port]
}
set input_missing  [ports_missing_delays input $data_inputs]
set output_missing [ports_missing_delays output $outputs]
note "Inputs with min and max delays" "[expr {[llength $data_inputs] - $input_missing}] of [llength $data_inputs]"
note "Outputs with min and max delays" "[expr {[llength $outputs] - $output_missing}] of [llength $outputs]"
if {[llength $data_inputs] == 0 || [llength $outputs] == 0 || $input_missing != 0 || $output_missing != 0} {
    fail "port without both a minimum and a maximum delay"
}

set reference_pin ""
if {[llength $references] == 1} {
    set reference_pin [get_pins -quiet [lindex $references 0]]
}
if {[llength $reference_pin] != 1 || ![get_property $reference_pin is_register_clock]} {
    fail "port delays not counted from one register clock pin ($references)"
    set reference_pin ""
} else {
    note "Port reference pin" [get_full_name $reference_pin]
}

# ----------------------------------------------------------------------------
# Port paths at each corner
# ----------------------------------------------------------------------------
# A connected port without a finite slack is not timed. An input with no
# load and an output driven by a tie cell have no path to time, and are
# counted apart. The clock's arrival at the reference pin is read off the
# worst input path of each corner and bound, where the input port's arrival
# is that arrival plus the port delay.
proc tied_off {pins} {
    set drivers 0
    foreach pin $pins {
        if {[get_property $pin direction] ne "output"} {
            continue
        }
        incr drivers
        foreach cell_pin [get_pins -quiet -of_objects [get_cells -of_objects $pin]] {
            if {[get_property $cell_pin direction] eq "input"} {
                return 0
            }
        }
    }
    return [expr {$drivers > 0}]
}

set untimed  0
set unloaded 0
set tied     0
foreach name [concat $data_inputs $outputs] {
    set port [get_ports $name]
    set net  [get_nets -quiet -of_objects $port]
    set pins {}
    if {$net ne ""} {
        set pins [get_pins -quiet -of_objects $net]
    }
    if {[llength $pins] == 0} {
        incr unloaded
        continue
    }
    if {[get_property $port direction] eq "output" && [tied_off $pins]} {
        incr tied
        continue
    }
    foreach bound {max min} {
        set slack [get_property $port slack_$bound]
        if {![string is double -strict $slack] || abs($slack) > 1e9} {
            incr untimed
            break
        }
    }
}
note "Ports without timed paths" $untimed
note "Ports on no cell (no path)" $unloaded
note "Outputs tied off (no path)" $tied
if {$untimed != 0} {
    fail "port paths not timed"
}

foreach corner $corners {
    foreach bound {max min} {
        set worst ""
        foreach group {input output} {
            if {$group eq "input"} {
                set paths [find_timing_paths -path_delay $bound -corner $corner -from [all_inputs]]
            } else {
                set paths [find_timing_paths -path_delay $bound -corner $corner -to [all_outputs]]
            }
            if {[llength $paths] == 0} {
                fail "no $group path timed for $bound at $corner"
                continue
            }
            set path  [lindex $paths 0]
            set slack [get_property $path slack]
            set worst [expr {$worst eq "" ? $slack : min($worst, $slack)}]
            if {$group eq "input" && $reference_pin ne ""} {
                set first   [lindex [get_property $path points] 0]
                set port    [get_full_name [get_property $first pin]]
                set arrival [expr {[get_property $first arrival] - [dict get $port_delay input $port $bound]}]
                note "Clock at reference pin $corner $bound (ps)" [format %.1f $arrival]
            }
        }
        if {$worst ne ""} {
            set kind [expr {$bound eq "max" ? "setup" : "hold"}]
            note "Worst port $kind slack $corner (ps)" [format %.1f $worst]
        }
    }
}

foreach corner $corners {
    with_output_to_variable latency_text {
        report_clock_latency -clocks clk -corner $corner -digits 1
    }
    set tree ""
    foreach line [split $latency_text "\n"] {
        if {[regexp {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency\s*$} $line -> earliest latest]} {
            set tree "$earliest to $latest"
            break
        }
    }
    if {$tree eq ""} {
        fail "clock latency at $corner not reported"
    } else {
        note "Clock latency $corner (ps)" $tree
    }
}

report_checks -path_delay min -corner [lindex $corners end] -from [all_inputs]
report_checks -path_delay min -corner [lindex $corners end] -to [all_outputs]

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
finish
