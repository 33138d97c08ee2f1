# Clock of sf_top.sdc without port budgets, for timing one unit alone
create_clock -name clk -period 2500 [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]
set_false_path -from [get_ports rst_ni]
