# ============================================================================
# nb_lsu.sdc : clock and port constraints of the load-store unit
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period      2778

create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Inputs leave flops in the core, a DTLB or the L1D and cross one top-level
# route, about a tenth of the period. Outputs reach flops there over a route
# of the same length. Most outputs leave flops here, but load writeback and
# cancel, the L1D tag and kill, and the allocation indices are combinational
# and share the same budgets. The minimum values are a fast clock-to-q and no
# route. Port delays count from the clock source.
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
# The reset is held for many cycles and reaches every control flop through
# one net that stays unbuffered until placement, so its delay before then
# means nothing. Only data pins are timed here.
set_false_path -from [get_ports rst]
