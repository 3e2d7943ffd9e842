# ============================================================================
# lq_tic.sdc : Lorca-TIC clock and port constraints
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# 53.125 GBd over 160 samples is 3011.76 ps, taken down to whole ps so that
# no tool rounds it up. The setup uncertainty holds the
# period jitter of the clock source and the skew to the blocks on either side.
# Hold compares one edge with itself, so jitter drops out and 20 ps is kept
# for skew that the propagated tree does not show.
set clk_period 3011
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold  20 [get_clocks clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# The ADC word, hold, the trim codes, the interrupt and the APB port all
# launch from and capture into flops on clk in the neighbouring blocks. A
# quarter of the period is left outside the block for the far flop and the
# wire to it. The minimum of 20 ps lies below the fastest clock-to-output of
# an ASAP7 flop at the fast corner (about 32 ps), so hold is checked against
# an earlier change than any neighbour can make.
set port_max [expr {0.25 * $clk_period}]
set port_min 20
set inputs   [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -clock clk -max $port_max $inputs
set_input_delay  -clock clk -min $port_min $inputs
set_output_delay -clock clk -max $port_max [all_outputs]
set_output_delay -clock clk -min $port_min [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# rst_n asserts asynchronously and is released through the reset
# synchronizer, so the port itself is not timed. The synchronized resets
# inside the block stay timed for recovery and removal.
set_false_path -from [get_ports rst_n]
