# ============================================================================
# time_reset.tcl : time the reset input after placement
# ============================================================================

unset_disable_timing [get_ports rst]
