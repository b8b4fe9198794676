# ============================================================================
# pnr_synth.tcl : synthesis of the top at the layout's sizes
# ============================================================================
# Words: the top's parameters as one list of name=value, then the words of
# synth.tcl. The script wraps read_rtl so that synth.tcl stays the one
# synthesis script of the project.

set top_parameters [lindex $argv 0]
set argv           [lrange $argv 1 end]

rename read_rtl read_rtl_plain

proc read_rtl {args} {
    set options {}
    foreach parameter $::top_parameters {
        lappend options -parameter $parameter
    }
    read_rtl_plain {*}$options {*}$args
}

source [file join [file dirname [info script]] synth.tcl]
