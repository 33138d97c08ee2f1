# 400 MHz controller clock; ASAP7 time unit is the picosecond
create_clock -name clk -period 2500 [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Hold is checked against the launching edge itself, so cycle jitter drops out and only the
# spread of the tree remains. The flow's hold repair otherwise runs into its buffer limit.
set_clock_uncertainty -hold 20 [get_clocks clk]

# Layout runs set SF_LAYOUT: the clock is propagated there and the reset is buffered
set layout [info exists ::env(SF_LAYOUT)]

# Port budgets: a third of the cycle outside the block on each side, and a hold margin
set ports_in [delete_from_list [all_inputs] [get_ports clk_i]]
set budget_options {}

# The neighbours of a piece launch and capture on leaves of the same clock tree, so once the
# clock is propagated the ports are timed against the arrival at one leaf of the piece's own
# tree rather than the ideal edge at clk_i. The tool then takes that leaf's insertion at each
# corner, for setup and for hold. Synthesis leaves no flop without a load, so the flow never
# removes one, and we take the first flop by name so that every step picks the same leaf.
if {$layout} {
  set leaves {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![string match fake* [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend leaves [get_full_name $pin]
    }
  }
  if {[llength $leaves] > 0} {
    set budget_options [list -reference_pin [get_pins [lindex [lsort $leaves] 0]]]
  }
}

# A layout piece whose neighbours are known may carry its own maximum delays in a budget file,
# which run_pnr.sh names in SF_BUDGET_FILE. Every other run keeps the flat budgets.
if {[info exists ::env(SF_BUDGET_FILE)]} {
  source $::env(SF_BUDGET_FILE)
} else {
  set_input_delay  -max 800 -clock clk {*}$budget_options $ports_in
  set_output_delay -max 800 -clock clk {*}$budget_options [all_outputs]
}
set_input_delay  -min 50 -clock clk {*}$budget_options $ports_in
set_output_delay -min 50 -clock clk {*}$budget_options [all_outputs]

# The reset is deasserted synchronously outside the block, so layout times its recovery and
# removal like any input. Before placement it is one unbuffered net on every flop, and the
# synthesis runs leave it out.
if {!$layout} {
  set_false_path -from [get_ports rst_ni]
}
