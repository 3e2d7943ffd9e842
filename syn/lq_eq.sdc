# ============================================================================
# lq_eq.sdc : clock and port constraints, both variants
# ============================================================================

# Clock, 53.125 GBd divided by 160 symbols (ps)
set clk_period 3012
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# Port budgets
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -clock clk -max [expr {0.25 * $clk_period}] $data_inputs
set_input_delay  -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {0.25 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The reset is asynchronous and released through the reset synchronizers, so
# only their recovery to the clock matters and the port itself is not timed.
set_false_path -from [get_ports rst_n]
