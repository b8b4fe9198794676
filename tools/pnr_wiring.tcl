# ============================================================================
# pnr_wiring.tcl : laypnr check of the final layout's wiring
# ============================================================================
# Reads PNR_LAYOUT (the final .odb) and PNR_WIRING (the result file).
# check_wiring counts opens, dead ends, rings and joints by metal alone.

set layout $::env(PNR_LAYOUT)
set result $::env(PNR_WIRING)

if {![file exists $layout]} {
    puts "wiring: missing $layout"
    exit 1
}

read_db $layout
set faults [check_wiring -verbose]

set out [open $result w]
puts $out [format "%-34s %s" "Wiring faults (opens, dead ends)" $faults]
close $out

if {$faults != 0} {
    exit 1
}
