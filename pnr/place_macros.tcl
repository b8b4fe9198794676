# ============================================================================
# place_macros.tcl : RAM macros at the west edge of the core
# ============================================================================

# ----------------------------------------------------------------------------
# Grid of the floorplan
# ----------------------------------------------------------------------------
# M4 tracks run every 48 nm from the die origin, and the M5 strap pairs of
# the power grid every 2.16 um. The pin edge is placed 0.576 um past a whole
# number of strap pitches from the core edge, which leaves the first 1.8 um
# in front of the pins clear of M5 straps.
set macro_master    fakeregfile_128x64
set m4_pitch        0.048
set strap_pitch     2.16
set pin_edge_offset 0.576
set macro_gap       4.32

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set die   [$block getDieArea]
set core  [$block getCoreArea]

set die_y  [expr {double([$die yMin]) / $dbu}]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_h [expr {double([$core dy]) / $dbu}]

set macros {}
foreach inst [$block getInsts] {
    if {[[$inst getMaster] getName] eq $macro_master} {
        lappend macros [$inst getName]
    }
}
set macros [lsort $macros]

# ----------------------------------------------------------------------------
# Placement
# ----------------------------------------------------------------------------
# Flipped about the Y axis (MY), the pins face east into the core and the
# back of the macro lies against the core edge. The macros are stacked about
# the middle of the core height.
if {[llength $macros] > 0} {
    set master [[ord::get_db] findMaster $macro_master]
    set width  [expr {double([$master getWidth]) / $dbu}]
    set height [expr {double([$master getHeight]) / $dbu}]

    set pitches  [expr {int(ceil(($width - $pin_edge_offset) / $strap_pitch))}]
    set pin_edge [expr {$core_x + $pin_edge_offset + $pitches * $strap_pitch}]
    set x        [expr {$pin_edge - $width}]

    set stack_h  [expr {[llength $macros] * $height + ([llength $macros] - 1) * $macro_gap}]
    set y        [expr {$core_y + ($core_h - $stack_h) / 2.0}]

    foreach name $macros {
        set track_y [expr {$die_y + round(($y - $die_y) / $m4_pitch) * $m4_pitch}]
        place_macro -macro_name $name -location [list $x $track_y] -orientation MY -exact
        puts "macro $name at [format %.3f $x] [format %.3f $track_y] MY"
        set y [expr {$track_y + $height + $macro_gap}]
    }
}
