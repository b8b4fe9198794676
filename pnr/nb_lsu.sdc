# ============================================================================
# nb_lsu.sdc : layout constraints of the load-store unit
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period      2778

create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port clock
# ----------------------------------------------------------------------------
# The ports are timed against a virtual clock that reaches the neighbouring
# flops as late as the tree reaches the block's own, so the port budgets
# count from the clock's arrival at the registers rather than from the clock
# port. Its source latency is the insertion delay of the tree at WC, measured
# per size and given by pnr/sizes.mk. One value serves both corners, because
# a minimum and a maximum would act as early and late latencies and add
# their spread to every port check. At BC the port clock is therefore later
# than the faster tree, so outputs get hold buffers and input hold is
# optimistic by the difference. Before the tree is built, clk carries the
# same latency as ideal network latency, which the propagated clock replaces.
set clk_latency     $::env(PNR_CLOCK_LATENCY)

create_clock -name clk_ports -period $clk_period
set_clock_latency -source $clk_latency [get_clocks clk_ports]
set_clock_latency $clk_latency [get_clocks clk]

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

set_input_delay  -max $input_max  -clock clk_ports $data_inputs
set_input_delay  -min $input_min  -clock clk_ports $data_inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# The reset net stays unbuffered until placement, so its timing is switched
# off here and switched back on by pnr/time_reset.tcl once the net has been
# buffered. From then on it is timed like any other input.
set_disable_timing [get_ports rst]
