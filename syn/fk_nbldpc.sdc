# clock, 96 MHz
set period 10.417
create_clock -name clk -period $period [get_ports clk]

# port budgets against neighbours on the same clock
set input_max [expr {0.3 * $period}]
set input_min 0.5
set output_max [expr {0.3 * $period}]
set output_min -0.3

set_input_delay -clock clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# s_axis_tready depends on s_axis_tlast in the same cycle. The path is timed
# through both port delays, which leaves 40 percent of the period for the
# gates inside, so it needs no exception.

# exceptions

# In a top (fk_nbldpc, fk_demod) rst_n asserts asynchronously and is released
# by the reset synchronizer u_reset_sync, so no path from the port has to meet
# the clock. A unit laid out alone has no synchronizer and takes the released
# reset at its rst_n port, so there the port delays above time its recovery
# and removal. The test looks for the synchronizer's cells rather than a port,
# because units such as the sequencer share the top's APB ports.
if {[llength [get_cells -quiet u_reset_sync.*]] > 0} {
  set_false_path -from [get_ports rst_n]
}
