# ============================================================================
# nb_lsu.sdc : layout constraints of the load-store unit
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period      2778

create_clock -name clk -period $clk_period [get_ports clk]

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

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# The reset net stays unbuffered until placement, so its timing is switched
# off here and switched back on by pnr/time_reset.tcl once the net has been
# buffered. From then on it is timed like any other input.
set_disable_timing [get_ports rst]
