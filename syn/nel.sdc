# Nellore-CABAC timing constraints, times in ps

create_clock -name clk -period 2222 [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold uncertainty is skew margin alone, because jitter moves both edges of a
# hold check together. The propagated clock tree already times the real skew.
set_clock_uncertainty -hold 20 [get_clocks clk]

set non_clock_inputs [delete_from_list [all_inputs] [get_ports clk]]

# Port budgets: 30 percent of the period for the logic outside
set port_delay_max 650
set port_delay_min 50

# The clock reaches the flip-flops outside a unit as late as its own, once the
# tree is built, so the port delays carry that insertion delay. They are given
# against the ideal clock because the latency of a virtual clock without
# -source is dropped after the clock tree.
set clock_insertion 200
set_input_delay -max [expr {$port_delay_max + $clock_insertion}] -clock clk $non_clock_inputs
set_input_delay -min [expr {$port_delay_min + $clock_insertion}] -clock clk $non_clock_inputs
set_output_delay -max [expr {$port_delay_max - $clock_insertion}] -clock clk [all_outputs]
set_output_delay -min [expr {$port_delay_min - $clock_insertion}] -clock clk [all_outputs]
