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

write_netlist $out_dir/$top.v
