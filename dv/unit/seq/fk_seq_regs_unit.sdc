# clock, 96 MHz
set period 10.417
create_clock -name clk -period $period [get_ports clk]

# port budgets as at the top
set_input_delay -clock clk -max [expr {0.3 * $period}] [all_inputs -no_clocks]
set_input_delay -clock clk -min 0.5 [all_inputs -no_clocks]
set_output_delay -clock clk -max [expr {0.3 * $period}] [all_outputs]
set_output_delay -clock clk -min -0.3 [all_outputs]

# No false path is set on rst_n, so that every path from the port to the
# table registers is reported.
