# ============================================================================
# synth.tcl : gatesyn synthesis of one top at the slow corner
# ============================================================================
# Words: top, file list, constraints, output folder, threads, cell
# libraries, macro libraries, barred cell patterns and options of the build.
# Macro libraries come last because the first library sets the time unit.

lassign $argv top file_list sdc_file out_dir threads cell_libs macro_libs dont_use build_options

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
set_thread_count $threads

foreach lib [concat $cell_libs $macro_libs] {
    read_liberty $lib
}
set_dont_use $dont_use

# ----------------------------------------------------------------------------
# Sources from the file list
# ----------------------------------------------------------------------------
set sources  {}
set includes {}

set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
        continue
    }
    if {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
        foreach dir [split [string trimright $dirs +] +] {
            lappend includes -include $dir
        }
    } else {
        lappend sources $line
    }
}
close $list_file

# Macros keep their Liberty views, whatever simulation model the list holds
set boxes {}
foreach lib $macro_libs {
    lappend boxes -blackbox [file rootname [file tail $lib]]
}

read_rtl -top $top {*}$includes {*}$boxes $sources

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
set_design_rules -same_polarity
read_sdc $sdc_file

synthesize {*}$build_options

# ----------------------------------------------------------------------------
# Reports and netlist
# ----------------------------------------------------------------------------
file mkdir $out_dir

report_results                                > $out_dir/results.txt
report_cell_usage                             > $out_dir/cells.txt
report_memories                               > $out_dir/memories.txt
report_checks -path_count 1000 -format end    > $out_dir/endpoints.txt
report_checks -path_count 1000                > $out_dir/paths.txt
report_estimate -path_count 4                 > $out_dir/estimate.txt
report_check_types                            > $out_dir/design_rules.txt

# ----------------------------------------------------------------------------
# Summary: worst path groups by start and end, and the layout estimate
# ----------------------------------------------------------------------------
# A group is one start and one end with the cell suffix and the trailing bit
# indices taken off (u_load_queue.exe_reg[14][1]$_SDFF_PP0_/D is
# u_load_queue.exe_reg). An unparsed line stops the run, so a changed report
# format never yields an empty summary.
proc bus_name {pin} {
    regsub {\$.*$} $pin {} name
    regsub {/[A-Za-z0-9]+$} $name {} name
    regsub {(\[[0-9]+\])+$} $name {} name
    return $name
}

proc read_lines {file_name} {
    set handle [open $file_name r]
    set text [read $handle]
    close $handle
    return [split [string trim $text] "\n"]
}

set group_slack [dict create]
set group_count [dict create]
set endpoints   0
foreach line [read_lines $out_dir/endpoints.txt] {
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
        error "endpoint summary: unparsed line '$line'"
    }
    incr endpoints
    set key [list [bus_name $start] [bus_name $end]]
    if {![dict exists $group_slack $key] || $slack < [dict get $group_slack $key]} {
        dict set group_slack $key $slack
    }
    dict incr group_count $key
}
if {$endpoints == 0} {
    error "endpoint summary: no timed endpoint"
}

set estimate_slack ""
foreach line [read_lines $out_dir/estimate.txt] {
    if {[regexp {^Path from (\S+) to (\S+): .*slack (\S+)$} $line -> start end slack]} {
        set estimate_slack [format "%.1f ps, %s to %s" $slack [bus_name $start] [bus_name $end]]
        break
    }
}
if {$estimate_slack eq ""} {
    error "estimate summary: no path in the layout estimate"
}

set groups [lsort -real -index 1 [lmap key [dict keys $group_slack] {
    list $key [dict get $group_slack $key]
}]]

set summary [open $out_dir/results.txt a]
puts $summary "worst slack, layout estimate $estimate_slack"
puts $summary "worst path groups of the $endpoints worst endpoints, fan-out wires:"
puts $summary [format "  %9s  %9s  %-40s  %s" "slack ps" endpoints start end]
foreach group [lrange $groups 0 9] {
    lassign $group key slack
    lassign $key start end
    puts $summary [format "  %9.1f  %9d  %-40s  %s" $slack [dict get $group_count $key] $start $end]
}
close $summary

write_netlist $out_dir/$top.v
