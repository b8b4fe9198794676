# ============================================================================
# nb_lsu.sdc : layout constraints of the load-store unit
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period      2778

create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Clock at the registers
# ----------------------------------------------------------------------------
# Every port delay counts from the clock's arrival at the clock pin of one
# register of the block, the mode hold flop of the register file, which
# exists under the same name at every size. The timer takes that arrival from
# the tree at each corner, so the ports follow the block's own clock at WC and
# at BC. A port clock latency per corner is not used, because the flow reads
# one SDC for both corners and the timer takes a minimum and a maximum latency
# as early and late arrival on every check, not as a value per corner. The
# flow writes the reference pin into the SDC of every step.
#
# Before the tree is built, clk carries the expected insertion delay at WC as
# ideal latency. The timer adds it at the reference pin of an output delay but
# not of an input delay, so until the tree is built input paths look shorter
# by that latency in setup and longer in hold. Hold is first repaired with the
# tree in place, and setup is repaired again after it. Synthesis reads the
# reference pin as the clock itself with the same latency, which leaves its
# port budgets as they were.
set clk_latency     $::env(PNR_CLOCK_LATENCY)

set_clock_latency $clk_latency [get_clocks clk]

set port_reference  [get_pins {u_regs.mode_hold_reg*/CLK}]
if {[llength $port_reference] != 1} {
    error "nb_lsu.sdc: expected one clock pin of u_regs.mode_hold_reg, found [llength $port_reference]"
}

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Inputs leave flops of the core, a DTLB or the L1D and cross one top-level
# route. Outputs reach flops there over a route of the same length. The
# minimum values are a fast clock-to-q and no route.
set input_max        280
set input_min         20
set output_max       280
set output_min         0

set data_inputs     [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -max $input_max  -clock clk -reference_pin $port_reference $data_inputs
set_input_delay  -min $input_min  -clock clk -reference_pin $port_reference $data_inputs
set_output_delay -max $output_max -clock clk -reference_pin $port_reference [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $port_reference [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# The reset net stays unbuffered until placement, so its timing is switched
# off here and switched back on by pnr/time_reset.tcl once the net has been
# buffered. From then on it is timed like any other input.
set_disable_timing [get_ports rst]
