# 400 MHz controller clock; ASAP7 time unit is the picosecond
create_clock -name clk -period 2500 [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Hold is checked against the launching edge itself, so cycle jitter drops out and only the
# spread of the tree remains. The flow's hold repair otherwise runs into its buffer limit.
set_clock_uncertainty -hold 20 [get_clocks clk]

# Layout runs set SF_LAYOUT: the clock is propagated there and the reset is buffered
set layout [info exists ::env(SF_LAYOUT)]

# Port budgets: a third of the cycle outside the block on each side, and a hold margin. The
# neighbours of a unit launch and capture on leaves of the same clock tree, but a port is timed
# against the ideal edge at clk_i. Once the clock is propagated we shift the budgets by 80 ps
# for that insertion delay, a little under the 95 ps of the smallest unit's tree at the fast corner.
set insertion [expr {$layout ? 80 : 0}]
set ports_in [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay  -max [expr {800 + $insertion}] -clock clk $ports_in
set_input_delay  -min [expr {50 + $insertion}] -clock clk $ports_in
set_output_delay -max [expr {800 - $insertion}] -clock clk [all_outputs]
set_output_delay -min [expr {50 - $insertion}] -clock clk [all_outputs]

# The reset is deasserted synchronously outside the block, so layout times its recovery and
# removal like any input. Before placement it is one unbuffered net on every flop, and the
# synthesis runs leave it out.
if {!$layout} {
  set_false_path -from [get_ports rst_ni]
}
